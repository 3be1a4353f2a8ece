// Slice unit test: hosts that keep every line read a busy set under a slow memory.
`include "dmsc_defs.vh"
`include "dmsc_config.vh"

module tb;

  `include "slice_bench.svh"

  // verilator lint_off UNUSEDPARAM
  // verilator lint_off UNUSEDSIGNAL

  // TEST SHAPE
  // Every line below is in cache set 0 and directory set 0 of the slice, three or more lines
  // for each directory way. Each host keeps up to SET_LINES reads outstanding and never gives
  // a line back, so the directory set stays full and most first passes defer an eviction.
  localparam SET_LINES = 24;
  localparam BUSY_HOSTS = 2;
  localparam MEMORY_LATENCY = 200;
  localparam ROUNDS = 4;  // each with a random stream of its own
  localparam ROUND_CYCLES = 12000;
  localparam STALL_LIMIT = 5000;  // cycles without a read answered while requests wait
  localparam DRAIN_LIMIT = 20000;
  localparam REQUEST_POOL = TRACKERS - EVICT_TRACKERS - MAINT_TRACKERS;

  req_msg_t req_queue[$];
  ack_msg_t ack_queue[$];
  snprsp_msg_t snprsp_queue[$];
  mem_read_t mem_reads[$];
  mem_write_t mem_writes[$];

  // HOSTS
  // busy marks a line with a ReadShared or ReadOwn outstanding. ReadOnce may go alongside.
  int host_outstanding[HOSTS];
  bit traffic_on = 0;

  // STATISTICS
  int count_requests = 0;
  int count_reads_checked = 0;
  int count_snoops = 0;
  int count_defers = 0;
  int count_reserves = 0;
  int count_replays = 0;
  int most_held = 0;
  int most_outstanding = 0;
  longint last_answer = 0;
  longint worst_latency = 0;

  function automatic int set_line(int index);
    return index * SET_GROUPS;
  endfunction

  // REQUEST ISSUE
  function automatic void issue(int host, int line, logic [2:0] op);
    int rid;
    rid = next_rid[host];
    for (int tries = 0; tries < 256 && requests[host][rid].valid; tries++) rid = (rid + 1) % 256;
    if (requests[host][rid].valid) return;
    next_rid[host] = (rid + 1) % 256;
    requests[host][rid] = '{1'b1, line, op, 512'd0, 64'd0, 8'd0, cycle};
    if (op != OP_ONCE) busy[host][line] = 1;
    host_outstanding[host]++;
    outstanding++;
    count_requests++;
    req_queue.push_back('{6'(host), op, 8'(rid), la_of(line)});
  endfunction

  // A host reads a line it lacks, upgrades a shared line and may read any line once. A
  // ReadShared or ReadOwn that the line's state or an outstanding one rules out becomes a
  // ReadOnce.
  function automatic void host_step(int host);
    int line;
    int choice;
    if (host_outstanding[host] >= SET_LINES) return;
    line   = set_line(pick(SET_LINES));
    choice = pick(3);
    if (choice == 0 && !busy[host][line] && host_state[host][line] == ST_I)
      issue(host, line, OP_RS);
    else if (choice == 1 && !busy[host][line] && host_state[host][line] != ST_UC)
      issue(host, line, OP_RO);
    else issue(host, line, OP_ONCE);
  endfunction

  // SNOOP ANSWERS
  // The hosts hold no dirty line, so every answer is a response without data.
  function automatic void answer_snoop(int host, logic op, logic [7:0] tracker, logic [41:0] la);
    int line;
    bit shared;
    line   = line_of(la);
    shared = 0;
    count_snoops++;
    if (host_state[host][line] != ST_I && op == `DMSC_SNP_DATA) begin
      shared = 1;
      host_state[host][line] = ST_SC;
    end else begin
      host_state[host][line] = ST_I;
    end
    snprsp_queue.push_back('{6'(host), tracker, shared, 1'b0, cycle});
  endfunction

  // READ DATA
  function automatic void take_data(int host, int rid, logic [7:0] tracker, logic [1:0] state,
                                    logic [7:0] poison, logic [511:0] data);
    request_t request;
    request = requests[host][rid];
    if (!request.valid) begin
      fail($sformatf("read data for host %0d rid %0d with no request", host, rid));
      return;
    end
    count_reads_checked++;
    if (data !== memory_data[request.line] || poison !== 8'd0)
      fail($sformatf(
           "host %0d line %0d op %0d read %h/%h expected %h",
           host,
           request.line,
           request.op,
           data[63:0],
           poison,
           memory_data[request.line][63:0]
           ));
    case (request.op)
      OP_RS: begin
        if (state != `DMSC_GRANT_SC) fail($sformatf("ReadShared granted %0d", state));
        host_state[host][request.line] = ST_SC;
      end
      OP_RO: begin
        if (state != `DMSC_GRANT_UC) fail($sformatf("ReadOwn granted %0d", state));
        host_state[host][request.line] = ST_UC;
      end
      default: begin
        if (state != `DMSC_GRANT_I) fail($sformatf("ReadOnce granted %0d", state));
      end
    endcase
    if (request.op != OP_ONCE) ack_queue.push_back('{6'(host), tracker, request.line, cycle});
    if (cycle - request.issued > worst_latency) worst_latency = cycle - request.issued;
    requests[host][rid].valid = 0;
    host_outstanding[host]--;
    outstanding--;
    last_answer = cycle;
  endfunction

  // INVARIANTS
  function automatic void check_owners();
    for (int index = 0; index < SET_LINES; index++) begin
      int owners;
      int holders;
      owners  = 0;
      holders = 0;
      for (int host = 0; host < HOSTS; host++) begin
        if (host_state[host][set_line(index)] == ST_UC) owners++;
        if (host_state[host][set_line(index)] != ST_I) holders++;
      end
      if (owners > 1 || (owners == 1 && holders > 1))
        fail($sformatf("line %0d has %0d owners and %0d holders", set_line(index), owners, holders
             ));
    end
  endfunction

  // CYCLE PROCESS
  mem_read_t read_out;
  mem_write_t write_out;
  bit read_out_valid = 0;
  bit write_out_valid = 0;
  bit stalled = 0;

  task automatic cycle_step();
    int held;
    if (!rst) begin
      // HANDSHAKES
      if (s_req_valid && s_req_ready) void'(req_queue.pop_front());
      // A host may start its next ReadShared or ReadOwn of a line once its CompAck has left.
      if (s_ack_valid) begin
        busy[int'(ack_queue[0].host)][ack_queue[0].line] = 0;
        void'(ack_queue.pop_front());
      end
      if (s_snprsp_valid) void'(snprsp_queue.pop_front());
      for (int host = 0; host < HOSTS; host++) begin
        if (m_snp_valid[host] && m_snp_ready[host]) begin
          answer_snoop(host, m_snp_op, m_snp_tracker, m_snp_la);
        end
      end
      if (m_rsp_valid && m_rsp_ready)
        fail($sformatf(
             "response %0d to host %0d rid %0d for a read", m_rsp_op, m_rsp_host, m_rsp_rid));
      if (m_dat_valid && m_dat_ready)
        take_data(int'(m_dat_host), int'(m_dat_rid), m_dat_tracker, m_dat_state, m_dat_poison,
                  m_dat_data);

      // MEMORY
      // Reads and writes are answered MEMORY_LATENCY cycles after their address handshake.
      if (m_mrd_valid && m_mrd_ready)
        mem_reads.push_back('{m_mrd_tag, m_mrd_la, cycle + MEMORY_LATENCY});
      if (s_mrd_valid && s_mrd_ready) read_out_valid = 0;
      if (m_mwr_valid && m_mwr_ready) begin
        fail($sformatf("memory write of line %0d from clean hosts", line_of(m_mwr_la)));
        mem_writes.push_back('{m_mwr_tag, cycle + MEMORY_LATENCY, 1'b0});
      end
      if (s_mwr_valid) write_out_valid = 0;
      if (!read_out_valid && mem_reads.size() > 0 && mem_reads[0].due <= cycle) begin
        read_out = mem_reads.pop_front();
        read_out_valid = 1;
      end
      if (!write_out_valid && mem_writes.size() > 0 && mem_writes[0].due <= cycle) begin
        write_out = mem_writes.pop_front();
        write_out_valid = 1;
      end

      // DECISIONS
      if (dut.dec_valid && dut.dec_replay) count_replays++;
      if (dut.dec_valid && dut.dec_defer) count_defers++;
      if (dut.dec_valid && dut.dec_reserve) count_reserves++;
      held = $countones(dut.u_tracker.hold_valid[REQUEST_POOL+:EVICT_TRACKERS]);
      if (held > most_held) most_held = held;
      if (outstanding > most_outstanding) most_outstanding = outstanding;

      // HOST ACTIVITY
      if (traffic_on) for (int host = 0; host < BUSY_HOSTS; host++) host_step(host);
      check_owners();

      // PROGRESS
      if (outstanding == 0) last_answer = cycle;
      if (!stalled && cycle - last_answer > STALL_LIMIT) begin
        stalled = 1;
        fail($sformatf(
             "no read answered in %0d cycles, %0d waiting, %0d evictions held, %0d in memory",
             STALL_LIMIT,
             outstanding,
             held,
             mem_reads.size()
             ));
      end
    end

    // DRIVE INPUTS
    s_req_valid <= !rst && init_done && req_queue.size() > 0;
    if (req_queue.size() > 0) begin
      s_req_host  <= req_queue[0].host;
      s_req_op    <= req_queue[0].op;
      s_req_rid   <= req_queue[0].rid;
      s_req_la    <= req_queue[0].la;
      s_req_class <= 4'd0;
    end
    s_ack_valid <= !rst && ack_queue.size() > 0;
    if (ack_queue.size() > 0) begin
      s_ack_host    <= ack_queue[0].host;
      s_ack_tracker <= ack_queue[0].tracker;
    end
    s_snprsp_valid <= !rst && snprsp_queue.size() > 0;
    if (snprsp_queue.size() > 0) begin
      s_snprsp_host    <= snprsp_queue[0].host;
      s_snprsp_tracker <= snprsp_queue[0].tracker;
      s_snprsp_shared  <= snprsp_queue[0].shared;
      s_snprsp_data    <= 1'b0;
    end
    m_snp_ready <= {HOSTS{!rst}};
    m_rsp_ready <= !rst;
    m_dat_ready <= !rst;
    m_mrd_ready <= !rst;
    m_mwr_ready <= !rst;
    s_mrd_valid <= !rst && read_out_valid;
    if (read_out_valid) begin
      s_mrd_tag    <= read_out.tag;
      s_mrd_data   <= memory_data[line_of(read_out.la)];
      s_mrd_poison <= 8'd0;
      s_mrd_error  <= 1'b0;
    end
    s_mwr_valid <= !rst && write_out_valid;
    if (write_out_valid) begin
      s_mwr_tag   <= write_out.tag;
      s_mwr_error <= 1'b0;
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle_step();
    end
  end

  // PHASES
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  initial begin
    int seed;
    int waited;
    seed = 0;
    void'($value$plusargs("seed=%d", seed));
    for (int line = 0; line < LINES; line++) begin
      for (int word = 0; word < 16; word++)
      memory_data[line][word*32+:32] = 32'(line * 1000 + word);
      for (int host = 0; host < HOSTS; host++) begin
        host_state[host][line] = ST_I;
        busy[host][line] = 0;
      end
    end
    for (int host = 0; host < HOSTS; host++) begin
      next_rid[host] = 0;
      host_outstanding[host] = 0;
    end

    rst = 1'b1;
    wait_cycles(5);
    rst <= 1'b0;
    wait (init_done);
    wait_cycles(2);

    // BUSY SET
    // The rounds follow each other with no drain, so each starts from the state the last
    // one left.
    traffic_on = 1;
    for (int round = 0; round < ROUNDS && !stalled; round++) begin
      random_state = 32'(seed * ROUNDS + round) ^ 32'h9e37_79b9;
      wait_cycles(ROUND_CYCLES);
    end
    traffic_on = 0;

    // DRAIN
    waited = 0;
    while ((outstanding > 0 || dut.u_tracker.valid != '0) && !stalled && waited < DRAIN_LIMIT) begin
      wait_cycles(1);
      waited++;
    end
    if (outstanding > 0 || dut.u_tracker.valid != '0)
      fail($sformatf("drain did not finish, %0d requests outstanding", outstanding));

    $display("requests %0d, reads checked %0d, snoops answered %0d, most outstanding %0d",
             count_requests, count_reads_checked, count_snoops, most_outstanding);
    $display("deferred evictions %0d, reserved ways %0d, replayed passes %0d", count_defers,
             count_reserves, count_replays);
    $display("most eviction trackers held %0d of %0d, worst read latency %0d cycles", most_held,
             EVICT_TRACKERS, worst_latency);
    if (count_defers < 100) fail("too few deferred evictions for a busy set");
    if (count_reserves != count_defers) fail("a deferred eviction reserved no way");
    if (most_held != EVICT_TRACKERS - 1)
      fail($sformatf("held eviction trackers peaked at %0d", most_held));
    if (errors == 0) begin
      $display("PASS slice busy set");
      $finish;
    end else begin
      $display("FAIL slice busy set: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
