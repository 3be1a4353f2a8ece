// Cover points of the slice's prefetch drops and kills that no passing top-level run reaches yet.
module dmsc_slice_prefetch_pending_cover (
    input       clk,
    input       rst,
    input       pf_budget_drop,
    input       order_drop,
    input [2:0] kill_valid,
    input       p3_prefetch_first,
    input       p3_live,
    input       p3_kill,
    input       p3_drop,
    input       p3_ecc_replay,
    input       p3_hit,
    input       p3_dir_exclusive
);

  // ACCEPTANCE
  c_budget_drop :
  cover property (@(posedge clk) disable iff (rst) pf_budget_drop);

  // ORDERING AND KILLS
  c_order_drop :
  cover property (@(posedge clk) disable iff (rst) order_drop);

  c_kill_p1 :
  cover property (@(posedge clk) disable iff (rst) kill_valid[0]);

  c_kill_p2 :
  cover property (@(posedge clk) disable iff (rst) kill_valid[1]);

  c_kill_p3 :
  cover property (@(posedge clk) disable iff (rst) kill_valid[2]);

  // P3 OUTCOMES
  wire dropped = p3_live & ~p3_kill & p3_prefetch_first & p3_drop & ~p3_ecc_replay;

  c_p3_drop_hit :
  cover property (@(posedge clk) disable iff (rst) dropped && p3_hit);

  c_p3_drop_exclusive :
  cover property (@(posedge clk) disable iff (rst) dropped && p3_dir_exclusive);

endmodule

bind dmsc_slice dmsc_slice_prefetch_pending_cover u_prefetch_pending_cover (
    .clk              (clk),
    .rst              (rst),
    .pf_budget_drop   (pf_budget_drop),
    .order_drop       (order_drop),
    .kill_valid       (kill_valid),
    .p3_prefetch_first(u_tag_pipe.u_check.p3_prefetch_first),
    .p3_live          (u_tag_pipe.u_check.p3_live),
    .p3_kill          (u_tag_pipe.u_check.kill_now[2]),
    .p3_drop          (u_tag_pipe.u_check.u_decide.prefetch_drop),
    .p3_ecc_replay    (u_tag_pipe.u_check.u_decide.ecc_replay),
    .p3_hit           (u_tag_pipe.u_check.u_decide.hit_found),
    .p3_dir_exclusive (u_tag_pipe.u_check.u_decide.dir_exclusive)
);
