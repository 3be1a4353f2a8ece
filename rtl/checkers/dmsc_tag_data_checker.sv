// Assertions on the tag pipeline's P4 snoop jobs and covers of its data stage.
module dmsc_tag_data_checker (
    input clk,
    input rst,
    input own_job,
    input evict_job,
    input m_victim_valid,
    input m_bwq_valid
);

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

bind dmsc_tag_data dmsc_tag_data_checker u_checker (.*);
