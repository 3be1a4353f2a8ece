// Maintenance engine: command phases, slice walks, drains, the host fence and the scrub timer.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"
module dmsc_maint #(
    parameter HOSTS  = `DMSC_CFG_HOSTS,
    parameter SLICES = `DMSC_CFG_SLICES
) (
    input clk,
    input rst,

    // COMMANDS FROM THE REGISTERS
    input                         maint_start,
    input  [`DMSC_MAINT_OP_W-1:0] maint_op,
    // Host IDs above the host count are refused by the registers.
    /* verilator lint_off UNUSEDSIGNAL */
    input  [ `DMSC_HOST_ID_W-1:0] maint_host,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [      `DMSC_LA_W-1:0] maint_start_la,
    input  [      `DMSC_LA_W-1:0] maint_end_la,
    output                        maint_busy,
    output                        maint_done,
    output                        maint_error,

    // BACKGROUND SCRUB
    input [31:0] scrub_interval,
    input        scrub_interval_write,

    // MEMORY WRITE ERRORS FROM ANY SOURCE
    input write_error,

    // HOST REMOVAL
    output [          HOSTS-1:0] fence,
    input  [          HOSTS-1:0] port_drained,
    input  [          HOSTS-1:0] router_holds,
    output                       close_valid,
    output [`DMSC_HOST_ID_W-1:0] close_host,

    // FAILED-WRITE RELEASE
    output release_failed,

    // SLICE WALKERS
    output [`DMSC_MAINT_OP_W-1:0] walk_op,
    output [ `DMSC_HOST_ID_W-1:0] walk_host,
    output [      `DMSC_LA_W-1:0] walk_start_la,
    output [      `DMSC_LA_W-1:0] walk_end_la,
    output                        walk_start,
    output                        walk_cache,
    input  [          SLICES-1:0] walk_done,
    output                        drain_start,
    input  [          SLICES-1:0] drain_done
);

  localparam HOST_W = (HOSTS > 1) ? $clog2(HOSTS) : 1;
  localparam LA_W = `DMSC_LA_W;
  localparam OP_W = `DMSC_MAINT_OP_W;
  localparam COUNT_W = 42;  // 32-bit interval in units of 1024 cycles

  // PHASES
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_FENCE = 3'd1;  // removal: accepted messages of the host drain
  localparam [2:0] PHASE_CLOSE = 3'd2;  // removal: waits closed, busy trackers finish
  localparam [2:0] PHASE_DIR = 3'd3;  // directory walk
  localparam [2:0] PHASE_DRAIN = 3'd4;  // trackers and writes busy after the directory walk
  localparam [2:0] PHASE_CACHE = 3'd5;  // cache walk
  localparam [2:0] PHASE_WRITES = 3'd6;  // writes issued up to the end of the cache walk

  reg [2:0] phase_reg;
  reg [2:0] phase_next;
  reg [OP_W-1:0] op_reg;
  reg [HOST_W-1:0] host_reg;
  reg [LA_W-1:0] start_la_reg;
  reg [LA_W-1:0] end_la_reg;
  reg background_reg;  // the running walk is a background scrub
  reg error_reg;
  reg walk_start_reg;
  reg walk_cache_reg;
  reg drain_start_reg;
  reg done_reg;
  reg done_error_reg;
  reg release_reg;
  reg [HOSTS-1:0] fence_reg;
  reg close_reg;

  // COMMAND HELD BEHIND A BACKGROUND SCRUB
  reg held_reg;
  reg [OP_W-1:0] held_op_reg;
  reg [HOST_W-1:0] held_host_reg;
  reg [LA_W-1:0] held_start_la_reg;
  reg [LA_W-1:0] held_end_la_reg;

  // SCRUB TIMER
  reg [COUNT_W-1:0] scrub_count_reg;
  reg scrub_due_reg;
  wire [COUNT_W-1:0] scrub_period = {scrub_interval, 10'd0};
  wire scrub_enabled = (scrub_interval != 32'd0);

  // A pulse to the slices is seen by them one cycle later, so each phase ignores the done
  // inputs while its own pulse is out.
  wire pulse_out = walk_start_reg | drain_start_reg;
  wire walks_done = ~pulse_out & (&walk_done);
  wire drains_done = ~pulse_out & (&drain_done);

  wire idle = (phase_reg == PHASE_IDLE);
  wire command_op_range = (maint_op == `DMSC_MAINT_FLUSH) | (maint_op == `DMSC_MAINT_INVALIDATE);
  wire               command_walks = command_op_range | (maint_op == `DMSC_MAINT_SCRUB) |
      (maint_op == `DMSC_MAINT_REMOVE);

  // A command that arrives during a background scrub is held until the scrub ends.
  wire start_held = idle & held_reg;
  wire start_command = idle & maint_start & ~held_reg;
  wire start_background = idle & ~maint_start & ~held_reg & scrub_due_reg;
  wire [OP_W-1:0] start_op = held_reg ? held_op_reg : maint_op;
  wire [HOST_W-1:0] start_host = held_reg ? held_host_reg : maint_host[HOST_W-1:0];
  wire               start_walks = start_held ? ((held_op_reg != `DMSC_MAINT_RELEASE) &
      (held_op_reg != `DMSC_MAINT_NONE)) : command_walks;
  wire start_any = (start_command | start_held) & start_walks;
  wire start_release = (start_command | start_held) & (start_op == `DMSC_MAINT_RELEASE);
  wire op_range = (op_reg == `DMSC_MAINT_FLUSH) | (op_reg == `DMSC_MAINT_INVALIDATE);
  wire finish;

  // PHASE SEQUENCE
  always @* begin
    phase_next = phase_reg;
    case (phase_reg)
      PHASE_IDLE: begin
        if (start_any) begin
          phase_next = (start_op == `DMSC_MAINT_REMOVE) ? PHASE_FENCE : PHASE_DIR;
        end else if (start_background) begin
          phase_next = PHASE_DIR;
        end
      end
      PHASE_FENCE: begin
        if (~pulse_out & port_drained[host_reg]) phase_next = PHASE_CLOSE;
      end
      PHASE_CLOSE: begin
        if (drains_done & ~router_holds[host_reg]) phase_next = PHASE_DIR;
      end
      PHASE_DIR: begin
        if (walks_done) phase_next = op_range ? PHASE_DRAIN : PHASE_IDLE;
      end
      PHASE_DRAIN: begin
        if (drains_done) phase_next = PHASE_CACHE;
      end
      PHASE_CACHE: begin
        if (walks_done) phase_next = PHASE_WRITES;
      end
      PHASE_WRITES: begin
        if (drains_done) phase_next = PHASE_IDLE;
      end
      default: phase_next = PHASE_IDLE;
    endcase
  end

  assign finish = ~idle & (phase_next == PHASE_IDLE);

  always @(posedge clk) begin
    if (rst) begin
      phase_reg       <= PHASE_IDLE;
      background_reg  <= 1'b0;
      error_reg       <= 1'b0;
      walk_start_reg  <= 1'b0;
      walk_cache_reg  <= 1'b0;
      drain_start_reg <= 1'b0;
      done_reg        <= 1'b0;
      done_error_reg  <= 1'b0;
      release_reg     <= 1'b0;
      fence_reg       <= {HOSTS{1'b0}};
      close_reg       <= 1'b0;
      held_reg        <= 1'b0;
      op_reg          <= `DMSC_MAINT_NONE;
      host_reg        <= {HOST_W{1'b0}};
    end else begin
      phase_reg       <= phase_next;
      walk_start_reg  <= 1'b0;
      drain_start_reg <= 1'b0;
      done_reg        <= 1'b0;
      done_error_reg  <= 1'b0;
      release_reg     <= start_release;

      // START
      if (start_any || start_background) begin
        op_reg         <= start_background ? `DMSC_MAINT_SCRUB : start_op;
        host_reg       <= start_host;
        background_reg <= start_background;
      end
      if (start_any && start_op == `DMSC_MAINT_REMOVE) begin
        fence_reg[start_host] <= 1'b1;
        drain_start_reg       <= 1'b1;
      end else if ((start_any && start_op != `DMSC_MAINT_REMOVE) || start_background) begin
        walk_start_reg <= 1'b1;
        walk_cache_reg <= 1'b0;
      end

      // HELD COMMAND
      if (maint_start && !start_command) begin
        held_reg <= 1'b1;
      end else if (start_held) begin
        held_reg <= 1'b0;
      end

      // PHASE PULSES
      if (phase_reg == PHASE_CLOSE && phase_next == PHASE_DIR) begin
        walk_start_reg <= 1'b1;
        walk_cache_reg <= 1'b0;
      end
      if (phase_reg == PHASE_DIR && phase_next == PHASE_DRAIN) drain_start_reg <= 1'b1;
      if (phase_reg == PHASE_DRAIN && phase_next == PHASE_CACHE) begin
        walk_start_reg <= 1'b1;
        walk_cache_reg <= 1'b1;
      end
      if (phase_reg == PHASE_CACHE && phase_next == PHASE_WRITES) drain_start_reg <= 1'b1;
      if (phase_reg == PHASE_FENCE && phase_next == PHASE_CLOSE) close_reg <= 1'b1;

      // WRITE ERRORS
      // Errors count from the accepting write, also while the command waits behind a scrub.
      if (maint_start) begin
        error_reg <= 1'b0;
      end else if (maint_busy && write_error) begin
        error_reg <= 1'b1;
      end

      // END
      if (finish) begin
        done_reg       <= ~background_reg;
        done_error_reg <= ~background_reg & (error_reg | write_error);
        fence_reg      <= {HOSTS{1'b0}};
        close_reg      <= 1'b0;
        background_reg <= 1'b0;
      end
      if (start_release) begin
        done_reg       <= 1'b1;
        done_error_reg <= held_reg & (error_reg | write_error);
      end
    end
  end

  always @(posedge clk) begin
    if (maint_start && !start_command) begin
      held_op_reg       <= maint_op;
      held_host_reg     <= maint_host[HOST_W-1:0];
      held_start_la_reg <= maint_start_la;
      held_end_la_reg   <= maint_end_la;
    end
    if (start_any) begin
      start_la_reg <= held_reg ? held_start_la_reg : maint_start_la;
      end_la_reg   <= held_reg ? held_end_la_reg : maint_end_la;
    end
  end

  // SCRUB TIMER
  // The count restarts when the interval is written and when a scrub ends.
  always @(posedge clk) begin
    if (rst) begin
      scrub_count_reg <= {COUNT_W{1'b0}};
      scrub_due_reg   <= 1'b0;
    end else if (scrub_interval_write || (finish && op_reg == `DMSC_MAINT_SCRUB)) begin
      scrub_count_reg <= {COUNT_W{1'b0}};
      scrub_due_reg   <= 1'b0;
    end else if (!scrub_enabled) begin
      scrub_count_reg <= {COUNT_W{1'b0}};
      scrub_due_reg   <= 1'b0;
    end else if (!scrub_due_reg) begin
      scrub_count_reg <= scrub_count_reg + 1'b1;
      scrub_due_reg   <= (scrub_count_reg + 1'b1 >= scrub_period);
    end
  end

  // OUTPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`DMSC_HOST_ID_W+HOST_W-1:0] host_wide = {{`DMSC_HOST_ID_W{1'b0}}, host_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  assign maint_busy = (~idle & ~background_reg) | held_reg;
  assign maint_done = done_reg;
  assign maint_error = done_error_reg;
  assign fence = fence_reg;
  assign close_valid = close_reg;
  assign close_host = host_wide[`DMSC_HOST_ID_W-1:0];
  assign release_failed = release_reg;
  assign walk_op = op_reg;
  assign walk_host = close_host;
  assign walk_start_la = start_la_reg;
  assign walk_end_la = end_la_reg;
  assign walk_start = walk_start_reg;
  assign walk_cache = walk_cache_reg;
  assign drain_start = drain_start_reg;

endmodule
