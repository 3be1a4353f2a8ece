// Cover points of the tracker pools: every tracker of a pool busy at once.
module dmsc_tracker_cover #(
    parameter TRACKERS       = 128,
    parameter EVICT_TRACKERS = 16,
    parameter MAINT_TRACKERS = 4
) (
    input                clk,
    input                rst,
    input [TRACKERS-1:0] valid
);

  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;
  localparam MAINT_BASE = TRACKERS - MAINT_TRACKERS;

  c_requests_full :
  cover property (@(posedge clk) disable iff (rst) &valid[REQUEST_POOL-1:0]);
  c_evictions_full :
  cover property (@(posedge clk) disable iff (rst) &valid[REQUEST_POOL+:EVICT_TRACKERS]);
  c_maintenance_full :
  cover property (@(posedge clk) disable iff (rst) &valid[MAINT_BASE+:MAINT_TRACKERS]);

endmodule

bind dmsc_tracker dmsc_tracker_cover #(
    .TRACKERS(TRACKERS),
    .EVICT_TRACKERS(EVICT_TRACKERS),
    .MAINT_TRACKERS(MAINT_TRACKERS)
) u_cover (
    .clk  (clk),
    .rst  (rst),
    .valid(valid)
);
