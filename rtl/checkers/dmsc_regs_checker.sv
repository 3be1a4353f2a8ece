// Assertions on the APB slave, interrupt, maintenance command pulse, class table and prefetch fields.
`include "dmsc_defs.vh"

module dmsc_regs_checker #(
    parameter HOSTS            = 16,
    parameter CLASSES          = 16,
    parameter PREFETCH_STREAMS = 8
) (
    input                               clk,
    input                               rst,
    input                               s_apb_psel,
    input                               s_apb_penable,
    input                               s_apb_pwrite,
    input [       `DMSC_APB_ADDR_W-1:0] s_apb_paddr,
    input [       `DMSC_APB_DATA_W-1:0] s_apb_pwdata,
    input                               s_apb_pready,
    input                               irq,
    input [                        6:0] irq_status_reg,
    input [                        6:0] irq_enable_reg,
    input                               maint_start,
    input                               command_pending_reg,
    input [    HOSTS*`DMSC_CLASS_W-1:0] host_class_reg,
    input [CLASSES*`DMSC_BW_RATE_W-1:0] bw_rate_reg,
    input [                  HOSTS-1:0] prefetch_enable_reg,
    input [      `DMSC_PF_REGION_W-1:0] pf_region_reg,
    input [      `DMSC_PF_DEGREE_W-1:0] pf_degree_reg,
    input [    `DMSC_PF_DISTANCE_W-1:0] pf_distance_reg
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

  // CLASS TABLE
  // A host never carries a class that has no table entry, and every stored rate is 1 to 1024.
  for (genvar h = 0; h < HOSTS; h++) begin : g_host
    a_host_class_range :
    assert property (@(posedge clk) disable iff (rst)
        int'(host_class_reg[h*`DMSC_CLASS_W+:`DMSC_CLASS_W]) < CLASSES);
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    a_rate_range :
    assert property (@(posedge clk) disable iff (rst)
        bw_rate_reg[c*`DMSC_BW_RATE_W+:`DMSC_BW_RATE_W] >= 1 &&
        bw_rate_reg[c*`DMSC_BW_RATE_W+:`DMSC_BW_RATE_W] <= 1024);
  end

  // PREFETCH
  a_prefetch_config_range :
  assert property (@(posedge clk) disable iff (rst)
      pf_region_reg <= `DMSC_PF_REGION_MAX && pf_degree_reg >= 1 &&
      pf_degree_reg <= `DMSC_PF_DEGREE_MAX && pf_distance_reg >= 1 &&
      pf_distance_reg <= `DMSC_PF_DISTANCE_MAX);

  a_no_detector_no_enable :
  assert property (@(posedge clk) disable iff (rst)
      PREFETCH_STREAMS == 0 |-> prefetch_enable_reg == '0);

endmodule

bind dmsc_regs dmsc_regs_checker #(
    .HOSTS           (HOSTS),
    .CLASSES         (CLASSES),
    .PREFETCH_STREAMS(PREFETCH_STREAMS)
) u_checker (.*);
