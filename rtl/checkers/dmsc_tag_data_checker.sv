// Assertions on the tag pipeline's P4 eviction trackers and snoop jobs, and covers of its data stage.
module dmsc_tag_data_checker #(
    parameter EVICT_TRACKERS = 8
) (
    input                                                           clk,
    input                                                           rst,
    input [                                     EVICT_TRACKERS-1:0] evict_free,
    input                                                           evict_now,
    input                                                           evict_alloc_valid,
    input [((EVICT_TRACKERS > 1) ? $clog2(EVICT_TRACKERS) : 1)-1:0] evict_free_index,
    input                                                           own_job,
    input                                                           evict_job,
    input                                                           m_victim_valid,
    input                                                           m_bwq_valid
);

  // EVICTION TRACKERS
  // A pass that needs an eviction tracker finds one, and it is free at that moment.
  a_evict_found :
  assert property (@(posedge clk) disable iff (rst) evict_now |-> evict_alloc_valid);

  a_evict_free :
  assert property (@(posedge clk) disable iff (rst) evict_alloc_valid |-> evict_free[evict_free_index]);

  a_one_snoop_job :
  assert property (@(posedge clk) disable iff (rst) !(own_job && evict_job));

  // Cover the paths that the unit test must reach.
  c_victim_written :
  cover property (@(posedge clk) disable iff (rst) m_victim_valid);
  c_bank_update :
  cover property (@(posedge clk) disable iff (rst) m_bwq_valid);
  c_eviction_snoop :
  cover property (@(posedge clk) disable iff (rst) evict_job);

endmodule

bind dmsc_tag_data dmsc_tag_data_checker #(.EVICT_TRACKERS(EVICT_TRACKERS)) u_checker (.*);
