// Reports the hosts that one busy tracker covers for the directory invariant.
`include "dmsc_defs.vh"

module dmsc_tracker_monitor #(
    parameter HOSTS = 16,
    parameter EVICT = 0
) (
    input                                         clk,
    input                                         rst,
    input                                         valid_reg,
    input [                   `DMSC_REQ_OP_W-1:0] op_reg,
    input [((HOSTS > 1) ? $clog2(HOSTS) : 1)-1:0] host_reg,
    input [                       `DMSC_LA_W-1:0] la_reg,
    input                                         first_reg,
    input                                         probe_reg,
    input                                         write_reg,
    input [                            HOSTS-1:0] targets_reg
);

  import "DPI-C" function void dmsc_monitor_cover(
    input string where,
    input int tracker,
    input bit busy,
    input longint unsigned la,
    input longint unsigned hosts
  );

  // COVERED HOSTS
  // Outstanding snoop targets, and the requester of a read until a first pass names it. A
  // pass that is replayed, rerun or deferred leaves first_reg set, and an overflow probe
  // names the requester only in its result pass. A granted WriteBack has already taken its
  // requester out of the entry, and covers it until both data beats have arrived.
  wire requester_read = (EVICT == 0) &&
      (op_reg == `DMSC_REQ_READ_SHARED || op_reg == `DMSC_REQ_READ_OWN);
  wire requester_writing = (EVICT == 0) && (op_reg == `DMSC_REQ_WRITE_BACK) && write_reg;
  wire requester_pending = valid_reg & ((requester_read & (first_reg | probe_reg)) |
                                        requester_writing);

  logic [HOSTS-1:0] covered;

  always_comb begin
    covered = valid_reg ? targets_reg : '0;
    if (requester_pending) covered[host_reg] = 1'b1;
  end

  // INSTANCE
  // The path ends in g_entry[N].u_entry.<this>, and the slice is two levels above g_entry.
  string where;
  int    tracker;

  function automatic void locate(string path);
    int open;
    int close;
    int dots;
    open = -1;
    close = -1;
    dots = 0;
    where = path;
    tracker = -1;
    for (int index = path.len() - 1; index > 0; index--) begin
      if (close < 0 && path.getc(index) == "]") close = index;
      else if (close >= 0 && open < 0 && path.getc(index) == "[") open = index;
      else if (open >= 0 && path.getc(index) == "." && ++dots == 2) begin
        where = path.substr(0, index - 1);
        break;
      end
    end
    if (open >= 0) tracker = path.substr(open + 1, close - 1).atoi();
  endfunction

  initial locate($sformatf("%m"));

  // REPORT ON CHANGE
  logic [HOSTS-1:0] reported_reg;
  logic [`DMSC_LA_W-1:0] reported_la_reg;

  always @(posedge clk) begin
    if (rst) begin
      reported_reg <= '0;
    end else if (covered != reported_reg || (covered != '0 && la_reg != reported_la_reg)) begin
      dmsc_monitor_cover(where, tracker, valid_reg, longint'(la_reg), longint'(covered));
      reported_reg    <= covered;
      reported_la_reg <= la_reg;
    end
  end

endmodule

bind dmsc_tracker_entry dmsc_tracker_monitor #(
    .HOSTS(HOSTS),
    .EVICT(EVICT)
) u_tracker_monitor (.*);
