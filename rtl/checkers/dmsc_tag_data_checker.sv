// Assertions on the tag pipeline's P4 eviction trackers, snoop jobs and error reports.
`include "dmsc_defs.vh"

module dmsc_tag_data_checker #(
    parameter TRACKERS       = 64,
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
    input                                                           m_bwq_valid,
    input                                                           p7_valid_reg,
    input                                                           p7_read_reg,
    input                                                           p7_flush_reg,
    input                                                           p7_dirty_reg,
    input                                                           p7_update_reg,
    input                                                           p7_full_wb_reg,
    input                                                           rewrite_now,
    input                                                           rewrite_check,
    input                                                           rewrite_drop,
    input                                                           refetch_now,
    input                                                           p7_data_valid,
    input                                                           p7_done_valid,
    input                                                           s_rd_valid,
    input [                                   `DMSC_LINE_WORDS-1:0] s_rd_double,
    input [                     `DMSC_TRACKER_GROUPS(TRACKERS)-1:0] group_here,
    input [                     `DMSC_TRACKER_GROUPS(TRACKERS)-1:0] group_read_drop,
    input [                     `DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p7_data_group,
    input [                     `DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p7_refetch_group,
    input [                     `DMSC_TRACKER_GROUPS(TRACKERS)-1:0] p7_rewrite_group,
    input [                                   `DMSC_LINE_WORDS-1:0] new_double,
    input [                                   `DMSC_LINE_WORDS-1:0] logged_double,
    input [                                   `DMSC_LINE_WORDS-1:0] seen_any,
    input [                                   `DMSC_LINE_WORDS-1:0] seen_double,
    input [                                   `DMSC_LINE_WORDS-1:0] logged_words,
    input                                                           data_error_valid,
    input [                                                    3:0] data_error_type,
    input                                                           tag_error_valid,
    input [                                                    3:0] tag_error_type
);

  // EVICTION TRACKERS
  // A pass that needs an eviction tracker finds one, and it is free at that moment.
  a_evict_found :
  assert property (@(posedge clk) disable iff (rst) evict_now |-> evict_alloc_valid);

  a_evict_free :
  assert property (@(posedge clk) disable iff (rst) evict_alloc_valid |-> evict_free[evict_free_index]);

  a_one_snoop_job :
  assert property (@(posedge clk) disable iff (rst) !(own_job && evict_job));

  // ERROR REPORTS
  // Each channel carries only its own classes, and the error classes a read stores for its
  // rewrite count a double-bit word as failing too.
  a_data_error_type :
  assert property (@(posedge clk) disable iff (rst) data_error_valid |->
      data_error_type inside {4'd3, 4'd6, 4'd7});

  a_tag_error_type :
  assert property (@(posedge clk) disable iff (rst) tag_error_valid |->
      tag_error_type inside {[4'd1 : 4'd5]});

  a_seen_classes :
  assert property (@(posedge clk) disable iff (rst) rewrite_check |->
      (seen_double & ~seen_any) == '0);

  a_flush_is_no_read :
  assert property (@(posedge clk) disable iff (rst) p7_valid_reg |-> !(p7_flush_reg && p7_read_reg));

  // A rewrite that finds a new double-bit word in a clean line logs it as uncorrectable,
  // writes nothing and sends its tracker to refetch the line.
  a_clean_double_dropped :
  assert property (@(posedge clk) disable iff (rst) rewrite_drop |-> refetch_now && !m_bwq_valid &&
      logged_double == new_double && new_double != '0 && !p7_dirty_reg);

  a_clean_double_logged :
  assert property (@(posedge clk) disable iff (rst) rewrite_drop |=> data_error_valid &&
      data_error_type == 4'd6);

  // WHOLE-LINE REPORTS
  // A WriteBack flagged for the feed is a first pass, and a first pass never updates the cache
  // at P7.
  a_whole_feed_first_pass :
  assert property (@(posedge clk) disable iff (rst) p7_valid_reg && p7_full_wb_reg |->
      !p7_update_reg);

  // GROUP RESULTS
  // The drop taken from the group copy matches the result's own flags, and each group's
  // results are the pipeline's results for a tracker of that group. A scan has no tracker.
  a_group_read_drop :
  assert property (@(posedge clk) disable iff (rst) (|group_read_drop) == (p7_valid_reg &&
      p7_read_reg && s_rd_valid && s_rd_double != '0 && !p7_dirty_reg));

  a_group_one :
  assert property (@(posedge clk) disable iff (rst) p7_done_valid |-> $onehot(group_here));

  a_group_refetch :
  assert property (@(posedge clk) disable iff (rst) p7_refetch_group == (refetch_now ? group_here :
      '0));

  a_group_rewrite :
  assert property (@(posedge clk) disable iff (rst) p7_rewrite_group == (rewrite_now ? group_here :
      '0));

  a_group_data :
  assert property (@(posedge clk) disable iff (rst) p7_data_group == (p7_data_valid ? group_here :
      '0));

  // Cover the paths that the unit test must reach.
  c_victim_written :
  cover property (@(posedge clk) disable iff (rst) m_victim_valid);
  c_bank_update :
  cover property (@(posedge clk) disable iff (rst) m_bwq_valid);
  c_eviction_snoop :
  cover property (@(posedge clk) disable iff (rst) evict_job);
  c_flush_rewrite :
  cover property (@(posedge clk) disable iff (rst) rewrite_now && p7_flush_reg);
  c_rewrite_drop :
  cover property (@(posedge clk) disable iff (rst) rewrite_drop);
  c_rewrite_logs :
  cover property (@(posedge clk) disable iff (rst) rewrite_check && logged_words != '0);
  c_two_channels :
  cover property (@(posedge clk) disable iff (rst) data_error_valid && tag_error_valid);

endmodule

bind dmsc_tag_data dmsc_tag_data_checker #(
    .TRACKERS      (TRACKERS),
    .EVICT_TRACKERS(EVICT_TRACKERS)
) u_checker (.*);
