// Cover points of the slice's prefetch events that the top-level runs reach.
module dmsc_slice_prefetch_cover #(
    parameter TRACKERS = 64
) (
    input                        clk,
    input                        rst,
    input [        TRACKERS-1:0] tracker_prefetch,
    input                        pf_age_drop,
    input                        order_valid,
    input                        order_join,
    input [$clog2(TRACKERS)-1:0] order_predecessor,
    input                        p3_prefetch_first,
    input                        p3_live,
    input                        p3_kill,
    input                        p3_refetch,
    input                        p3_drop,
    input                        p3_fill,
    input                        p3_ecc_replay,
    input                        p3_dir_lost,
    input                        p3_failed,
    input                        p3_invalidate_busy,
    input                        p3_victim_found,
    input                        pf_fill_event,
    input                        pipe_pf_drop,
    input                        pipe_pf_useful,
    input                        pipe_pf_unused,
    input                        handover_valid
);

  // P0 SLOT
  c_age_drop :
  cover property (@(posedge clk) disable iff (rst) pf_age_drop);

  // P3 OUTCOMES
  // Each reason is covered where it drops a pass that goes on to P4. Several can hold at once.
  wire decided = p3_live & ~p3_kill & p3_prefetch_first;
  wire dropped = decided & p3_drop;

  c_p3_allocate :
  cover property (@(posedge clk) disable iff (rst) decided && p3_fill);

  c_p3_drop_ecc :
  cover property (@(posedge clk) disable iff (rst) dropped && p3_ecc_replay);

  c_p3_drop_lost :
  cover property (@(posedge clk) disable iff (rst) dropped && !p3_ecc_replay && p3_dir_lost);

  c_p3_drop_failed :
  cover property (@(posedge clk) disable iff (rst) dropped && !p3_ecc_replay && p3_failed);

  c_p3_drop_invalidate :
  cover property (@(posedge clk) disable iff (rst) dropped && !p3_ecc_replay && p3_invalidate_busy);

  c_p3_drop_no_way :
  cover property (@(posedge clk) disable iff (rst) dropped && !p3_ecc_replay && !p3_victim_found);

  c_outcome_drop :
  cover property (@(posedge clk) disable iff (rst) pipe_pf_drop);

  // FILL AND USE
  c_filled :
  cover property (@(posedge clk) disable iff (rst) pf_fill_event);

  c_poisoned_invalidate :
  cover property (@(posedge clk) disable iff (rst) p3_live && !p3_kill && p3_refetch && p3_drop);

  c_useful :
  cover property (@(posedge clk) disable iff (rst) pipe_pf_useful);

  c_unused :
  cover property (@(posedge clk) disable iff (rst) pipe_pf_unused);

  // A demand that orders behind a prefetch still in flight.
  c_late_chained :
  cover property (@(posedge clk) disable iff (rst)
      order_valid && order_join && tracker_prefetch[order_predecessor]);

  // A read that takes over a prefetch whose fill has not arrived.
  c_late_takeover :
  cover property (@(posedge clk) disable iff (rst) handover_valid);

endmodule

bind dmsc_slice dmsc_slice_prefetch_cover #(
    .TRACKERS(TRACKERS)
) u_prefetch_cover (
    .clk(clk),
    .rst(rst),
    .tracker_prefetch(tracker_prefetch),
    .pf_age_drop(pf_age_drop),
    .order_valid(order_valid),
    .order_join(order_join),
    .order_predecessor(order_predecessor),
    .p3_prefetch_first(u_tag_pipe.u_check.p3_prefetch_first),
    .p3_live(u_tag_pipe.u_check.p3_live),
    .p3_kill(u_tag_pipe.u_check.kill_now[2]),
    .p3_refetch(u_tag_pipe.u_check.u_decide.refetch & u_tag_pipe.u_check.u_decide.op_prefetch),
    .p3_drop(u_tag_pipe.u_check.u_decide.prefetch_drop),
    .p3_fill(u_tag_pipe.u_check.u_decide.fill),
    .p3_ecc_replay(u_tag_pipe.u_check.u_decide.ecc_replay),
    .p3_dir_lost(|u_tag_pipe.u_check.u_decide.dir_lost),
    .p3_failed(u_tag_pipe.u_check.u_decide.failed),
    .p3_invalidate_busy(u_tag_pipe.u_check.u_decide.invalidate_busy),
    .p3_victim_found(u_tag_pipe.u_check.u_decide.victim_found),
    .pf_fill_event(pf_fill_event),
    .pipe_pf_drop(pipe_pf_drop),
    .pipe_pf_useful(pipe_pf_useful),
    .pipe_pf_unused(pipe_pf_unused),
    .handover_valid(handover_valid)
);
