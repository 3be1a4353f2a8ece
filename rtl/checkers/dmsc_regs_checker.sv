// Assertions on the APB slave, the interrupt output and the maintenance command pulse.
`include "dmsc_defs.vh"

module dmsc_regs_checker (
    input                        clk,
    input                        rst,
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input [`DMSC_APB_ADDR_W-1:0] s_apb_paddr,
    input [`DMSC_APB_DATA_W-1:0] s_apb_pwdata,
    input                        s_apb_pready,
    input                        irq,
    input [                 6:0] irq_status_reg,
    input [                 6:0] irq_enable_reg,
    input                        maint_start,
    input                        command_pending_reg
);

  // APB PROTOCOL
  a_no_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_apb_pready);

  a_zero_wait :
  assert property (@(posedge clk) !rst |-> s_apb_pready);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && !s_apb_penable |=>
      s_apb_psel && s_apb_penable && $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata}
  ));

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) irq == |(irq_status_reg & irq_enable_reg));

  // MAINTENANCE
  a_start_pulse :
  assert property (@(posedge clk) disable iff (rst) maint_start |-> command_pending_reg);

  a_start_single :
  assert property (@(posedge clk) disable iff (rst) maint_start |=> !maint_start);

endmodule

bind dmsc_regs dmsc_regs_checker u_checker (.*);
