// Assertions on what a prefetch pass may write and send.
`include "dmsc_defs.vh"
module dmsc_tag_prefetch_checker #(
    parameter HOSTS      = 4,
    parameter CACHE_WAYS = 16,
    parameter CLASSES    = 4,
    parameter TRACKERS   = 64
) (
    input                          clk,
    input                          rst,
    input [CLASSES*CACHE_WAYS-1:0] class_way_mask,
    input                          p4_valid,
    input                          p4_prefetch,
    input [  $clog2(TRACKERS)-1:0] p4_tracker,
    input [     `DMSC_CLASS_W-1:0] p4_class,
    input [                   3:0] p4_ecc_type,
    input                          p4_evict_alloc,
    input                          write_dir,
    input                          dec_valid,
    input [             HOSTS-1:0] dec_snoop_targets,
    input                          dec_fill,
    input                          dec_read_data,
    input                          dec_rsp_valid,
    input                          dec_ack,
    input                          dec_pending_valid,
    input [$clog2(CACHE_WAYS)-1:0] dec_pending_way,
    input                          m_job_valid,
    input [  $clog2(TRACKERS)-1:0] m_job_tracker,
    input                          m_miss_valid,
    input                          handover_valid,
    input [  $clog2(TRACKERS)-1:0] handover_from,
    input [  $clog2(TRACKERS)-1:0] handover_to,
    input                          failed_overflow
);

  wire prefetch_pass = p4_valid && p4_prefetch;

  // The pass reads its class's mask at P2, two cycles before its decision.
  logic [CLASSES*CACHE_WAYS-1:0] mask_at_p3;
  logic [CLASSES*CACHE_WAYS-1:0] mask_at_p2;

  always @(posedge clk) begin
    mask_at_p3 <= class_way_mask;
    mask_at_p2 <= mask_at_p3;
  end

  // DIRECTORY
  // A prefetch writes a directory row only to correct an entry it found in error.
  a_prefetch_dir_ecc_only :
  assert property (@(posedge clk) disable iff (rst) prefetch_pass && write_dir |->
      p4_ecc_type != 4'd0);

  a_prefetch_no_dir_evict :
  assert property (@(posedge clk) disable iff (rst) prefetch_pass |-> !p4_evict_alloc);

  // HOSTS
  a_prefetch_silent :
  assert property (@(posedge clk) disable iff (rst) prefetch_pass && dec_valid |->
      dec_snoop_targets == '0 && !dec_read_data && !dec_rsp_valid && !dec_ack);

  a_prefetch_no_snoop_job :
  assert property (@(posedge clk) disable iff (rst) prefetch_pass && m_job_valid |->
      m_job_tracker != p4_tracker);

  // ALLOCATION
  a_prefetch_in_mask :
  assert property (@(posedge clk) disable iff (rst) prefetch_pass && dec_pending_valid |->
      mask_at_p2[int'(p4_class)*CACHE_WAYS+int'(dec_pending_way)]);

  // The P3 decision reads a registered copy of the failed-write overflow flag, so a prefetch
  // decided at P4 saw the flag of two cycles before.
  a_prefetch_no_fill_after_overflow :
  assert property (@(posedge clk) disable iff (rst) prefetch_pass && dec_fill |-> !$past(
      failed_overflow, 2
  ));

  // TAKEOVER
  // A read that takes a prefetch over allocates the prefetch's way, waits for its fill and
  // sends no memory read of its own.
  a_takeover_no_read :
  assert property (@(posedge clk) disable iff (rst) handover_valid |->
      dec_valid && dec_fill && dec_pending_valid && dec_read_data && !m_miss_valid &&
      handover_from != handover_to);

  c_takeover :
  cover property (@(posedge clk) disable iff (rst) handover_valid);

  c_prefetch_allocates :
  cover property (@(posedge clk) disable iff (rst) prefetch_pass && dec_pending_valid);

endmodule

bind dmsc_tag_pipe dmsc_tag_prefetch_checker #(
    .HOSTS     (HOSTS),
    .CACHE_WAYS(CACHE_WAYS),
    .CLASSES   (CLASSES),
    .TRACKERS  (TRACKERS)
) u_prefetch_checker (.*);
