// Crossbar against per-pair order queues, with fairness and work conservation at every output.
module tb_channel_xbar #(
    parameter INPUTS     = 4,
    parameter OUTPUTS    = 5,
    parameter OUTPUT_REG = 0,
    parameter MULTICAST  = 0,
    parameter INPUT_SLOT = 0,
    parameter DATA_LAG   = 0,
    parameter SEED       = 1,
    parameter CYCLES     = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  // A payload carries its source, a serial number and filler, so every delivery can be traced.
  localparam WIDTH = 48;

  // Last cycle's transfer at each output, for a crossbar whose data lags its handshake
  bit lag_valid [OUTPUTS];
  int lag_source[OUTPUTS];
  int lag_number[OUTPUTS];
  localparam DEST_W = 6;

  logic                      rst;
  logic [INPUTS*OUTPUTS-1:0] pair_valid;
  wire  [INPUTS*OUTPUTS-1:0] pair_ready;
  // The routed inputs are unread when the matrix crossbar is under test.
  // verilator lint_off UNUSEDSIGNAL
  logic [        INPUTS-1:0] s_valid;
  wire  [        INPUTS-1:0] s_ready;
  logic [ INPUTS*DEST_W-1:0] s_dest;
  // verilator lint_on UNUSEDSIGNAL
  logic [  INPUTS*WIDTH-1:0] s_data;
  wire  [       OUTPUTS-1:0] m_valid;
  logic [       OUTPUTS-1:0] m_ready;
  wire  [ OUTPUTS*WIDTH-1:0] m_data;

  generate
    if (MULTICAST != 0) begin : g_matrix
      dmsc_channel_xbar #(
          .INPUTS    (INPUTS),
          .OUTPUTS   (OUTPUTS),
          .WIDTH     (WIDTH),
          .OUTPUT_REG(OUTPUT_REG),
          .INPUT_SLOT(INPUT_SLOT)
      ) u_dut (
          .clk    (clk),
          .rst    (rst),
          .s_valid(pair_valid),
          .s_ready(pair_ready),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data)
      );
      assign s_ready = '0;
    end else begin : g_routed
      dmsc_routed_xbar #(
          .INPUTS    (INPUTS),
          .OUTPUTS   (OUTPUTS),
          .WIDTH     (WIDTH),
          .DEST_W    (DEST_W),
          .OUTPUT_REG(OUTPUT_REG),
          .DATA_LAG  (DATA_LAG)
      ) u_dut (
          .clk    (clk),
          .rst    (rst),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_dest (s_dest),
          .s_data (s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data (m_data)
      );
      // Per-pair readies are rebuilt from the single ready and the destination.
      for (genvar i = 0; i < INPUTS; i++) begin : g_pair
        for (genvar o = 0; o < OUTPUTS; o++) begin : g_output
          assign pair_ready[i*OUTPUTS+o] = s_ready[i] && (int'(s_dest[i*DEST_W+:DEST_W]) == o);
        end
      end
    end
  endgenerate

  // MODEL
  logic [OUTPUTS-1:0] targets[INPUTS];  // outputs still to reach with the current payload
  logic [WIDTH-1:0] payload[INPUTS];
  int serial[INPUTS];
  int expected[INPUTS][OUTPUTS][$];  // serials in flight per pair, oldest first
  int waited[INPUTS][OUTPUTS];
  int in_slot[INPUTS][OUTPUTS];  // accepted into a pair slot, not yet delivered
  int offer_percent;
  int ready_percent;
  bit permutation;
  int moved;
  int max_wait;
  int permutation_cycles;
  int flush_left;
  string kind;

  function automatic logic [WIDTH-1:0] make_payload(logic [7:0] source, logic [23:0] number);
    logic [15:0] filler;
    filler = 16'(random_word());
    return {filler, source, number};
  endfunction

  task automatic new_payload(int i, int phase_offset);
    logic [OUTPUTS-1:0] chosen;
    chosen = '0;
    if (permutation) begin
      chosen[(i+phase_offset)%OUTPUTS] = 1'b1;
    end else if (MULTICAST != 0) begin
      while (chosen == '0) begin
        for (int o = 0; o < OUTPUTS; o++) chosen[o] = random_chance(40);
      end
    end else begin
      // Half the traffic goes to output 0, so inputs meet there.
      chosen[random_chance(50)?0 : random_below(OUTPUTS)] = 1'b1;
    end
    targets[i] = chosen;
    serial[i]++;
    payload[i] = make_payload(8'(i), 24'(serial[i]));
    for (int o = 0; o < OUTPUTS; o++) begin
      if (chosen[o]) expected[i][o].push_back(serial[i]);
    end
  endtask

  task automatic clear_model();
    for (int o = 0; o < OUTPUTS; o++) lag_valid[o] = 1'b0;
    for (int i = 0; i < INPUTS; i++) begin
      targets[i] = '0;
      for (int o = 0; o < OUTPUTS; o++) begin
        expected[i][o].delete();
        waited[i][o]  = 0;
        in_slot[i][o] = 0;
      end
    end
  endtask

  task automatic drive();
    for (int i = 0; i < INPUTS; i++) begin
      logic [DEST_W-1:0] destination;
      destination = '0;
      for (int o = 0; o < OUTPUTS; o++) begin
        pair_valid[i*OUTPUTS+o] = targets[i][o];
        if (targets[i][o]) destination = DEST_W'(o);
      end
      s_valid[i] = (targets[i] != '0);
      s_dest[i*DEST_W+:DEST_W] = destination;
      s_data[i*WIDTH+:WIDTH] = payload[i];
    end
  endtask

  task automatic step(bit draining, int phase_offset);
    int granted[OUTPUTS];
    @(negedge clk);

    // STIMULUS
    for (int i = 0; i < INPUTS; i++) begin
      if (targets[i] == '0 && !draining && random_chance(offer_percent)) begin
        new_payload(i, phase_offset);
      end
    end
    for (int o = 0; o < OUTPUTS; o++) begin
      m_ready[o] = draining || permutation || random_chance(ready_percent);
    end
    drive();
    #1;

    // OUTPUT CHECK
    // A direct output follows this cycle's offers, so outputs are read after the inputs settle.
    // With the data lagging, an output shows the payload of last cycle's transfer, whatever
    // its input offers now.
    for (int o = 0; o < OUTPUTS; o++) begin
      if (DATA_LAG != 0) begin
        if (lag_valid[o] && (int'(m_data[o*WIDTH+24+:8]) != lag_source[o] ||
                             int'(m_data[o*WIDTH+:24]) != lag_number[o])) begin
          $fatal(1,
                 "tb_channel_xbar: output %0d shows %h after a transfer from input %0d serial %0d",
                 o, m_data[o*WIDTH+:WIDTH], lag_source[o], lag_number[o]);
        end
      end else if (m_valid[o]) begin
        int source;
        int number;
        source = int'(m_data[o*WIDTH+24+:8]);
        number = int'(m_data[o*WIDTH+:24]);
        if (source >= INPUTS || expected[source][o].size() == 0) begin
          $fatal(1, "tb_channel_xbar: output %0d offers unknown payload %h", o,
                 m_data[o*WIDTH+:WIDTH]);
        end
        if (number != expected[source][o][0]) begin
          $fatal(1, "tb_channel_xbar: output %0d from input %0d serial %0d, expected %0d", o,
                 source, number, expected[source][o][0]);
        end
      end
    end

    // GRANT CHECK
    // Pair slots take an offer whenever they are free, so with slots the checks move to the
    // outputs: an output with a filled slot and ready must transfer.
    for (int o = 0; o < OUTPUTS; o++) begin
      int offers;
      int held;
      bit output_open;
      granted[o] = 0;
      offers = 0;
      held = 0;
      for (int i = 0; i < INPUTS; i++) begin
        if (pair_valid[i*OUTPUTS+o]) offers++;
        held += in_slot[i][o];
        if (pair_ready[i*OUTPUTS+o] && pair_valid[i*OUTPUTS+o]) granted[o]++;
        if (INPUT_SLOT == 0 && pair_ready[i*OUTPUTS+o] && !pair_valid[i*OUTPUTS+o]) begin
          $fatal(1, "tb_channel_xbar: ready without valid");
        end
      end
      if (INPUT_SLOT != 0) begin
        if (held != 0 && m_ready[o] && !m_valid[o]) begin
          $fatal(1, "tb_channel_xbar: output %0d idle with %0d payloads in slots", o, held);
        end
      end else begin
        if (granted[o] > 1) $fatal(1, "tb_channel_xbar: output %0d took two inputs", o);
        output_open = (OUTPUT_REG != 0) ? (!m_valid[o] || m_ready[o]) : m_ready[o];
        if (offers != 0 && output_open && granted[o] == 0) begin
          $fatal(1, "tb_channel_xbar: output %0d idle with %0d offers", o, offers);
        end
        if (OUTPUT_REG == 0 && m_valid[o] != (offers != 0)) begin
          $fatal(1, "tb_channel_xbar: output %0d valid %0b with %0d offers", o, m_valid[o], offers);
        end
      end
    end
    if (permutation && pair_valid != '0 && (pair_valid & ~pair_ready) != '0) begin
      $fatal(1, "tb_channel_xbar: input stalled with every output free");
    end
    if (permutation) permutation_cycles++;

    // FAIRNESS
    // Without slots, count the grants to others while a pair offers. With slots, count the
    // deliveries of others while a pair's slot is full.
    for (int i = 0; i < INPUTS; i++) begin
      for (int o = 0; o < OUTPUTS; o++) begin
        bit waiting;
        bit passed;
        if (INPUT_SLOT != 0) begin
          // A pair that delivers this cycle has not been passed over.
          waiting = (in_slot[i][o] != 0) &&
              !(m_valid[o] && m_ready[o] && int'(m_data[o*WIDTH+24+:8]) == i);
          passed = m_valid[o] && m_ready[o] && int'(m_data[o*WIDTH+24+:8]) != i;
        end else begin
          waiting = pair_valid[i*OUTPUTS+o] && !pair_ready[i*OUTPUTS+o];
          passed  = (granted[o] != 0);
        end
        if (waiting && passed) begin
          waited[i][o]++;
          if (waited[i][o] > max_wait) max_wait = waited[i][o];
          if (waited[i][o] > INPUTS - 1) begin
            $fatal(1, "tb_channel_xbar: input %0d passed over %0d times at output %0d", i,
                   waited[i][o], o);
          end
        end else if (!waiting) begin
          waited[i][o] = 0;
        end
      end
    end

    // MODEL UPDATE
    for (int o = 0; o < OUTPUTS; o++) begin
      lag_valid[o] = 1'b0;
      if (m_valid[o] && m_ready[o]) begin
        for (int i = 0; i < INPUTS; i++) begin
          bit from_input;
          from_input = (DATA_LAG != 0) ? (pair_ready[i*OUTPUTS+o] && pair_valid[i*OUTPUTS+o]) :
              (int'(m_data[o*WIDTH+24+:8]) == i);
          if (from_input) begin
            if (DATA_LAG != 0) begin
              lag_valid[o]  = 1'b1;
              lag_source[o] = i;
              lag_number[o] = expected[i][o][0];
            end
            void'(expected[i][o].pop_front());
            if (INPUT_SLOT != 0) in_slot[i][o]--;
          end
        end
        moved++;
      end
    end
    for (int i = 0; i < INPUTS; i++) begin
      for (int o = 0; o < OUTPUTS; o++) begin
        if (pair_ready[i*OUTPUTS+o] && pair_valid[i*OUTPUTS+o]) begin
          targets[i][o] = 1'b0;
          if (INPUT_SLOT != 0) in_slot[i][o]++;
        end
      end
    end
  endtask

  initial begin
    done = 1'b0;
    random_seed();
    rst = 1'b1;
    pair_valid = '0;
    s_valid = '0;
    s_dest = '0;
    s_data = '0;
    m_ready = '0;
    offer_percent = 50;
    ready_percent = 50;
    permutation = 1'b0;
    moved = 0;
    max_wait = 0;
    permutation_cycles = 0;
    for (int i = 0; i < INPUTS; i++) begin
      serial[i]  = 0;
      payload[i] = '0;
    end
    clear_model();
    repeat (3) @(negedge clk);
    rst = 1'b0;

    // A flush drains the crossbar before a permutation phase, and the last 100 cycles drain it
    // for the final check.
    flush_left = 0;
    for (int cycle = 0; cycle < CYCLES + 100; cycle++) begin
      // TRAFFIC PHASES
      // The permutation phase waits for the crossbar to empty, then sends each input to its
      // own output with every output ready, which must move every input on every cycle.
      if (cycle % 1000 == 0 && cycle < CYCLES) begin
        permutation = 1'b0;
        case (random_below(
            4
        ))
          0: begin
            offer_percent = 100;
            ready_percent = 100;
          end
          1: begin
            offer_percent = 100;
            ready_percent = 30;
          end
          2: begin
            offer_percent = 100;
            ready_percent = 100;
            if (INPUTS <= OUTPUTS) flush_left = 20;
          end
          default: begin
            offer_percent = 10 + random_below(91);
            ready_percent = 10 + random_below(91);
          end
        endcase
      end
      if (cycle == CYCLES) permutation = 1'b0;

      // RESET IN TRAFFIC
      if (cycle % 6000 == 5999 && cycle < CYCLES) begin
        @(negedge clk);
        rst = 1'b1;
        clear_model();
        drive();
        @(negedge clk);
        rst = 1'b0;
        if (OUTPUT_REG != 0 && m_valid != '0) $fatal(1, "tb_channel_xbar: valid after reset");
      end

      step(flush_left != 0 || cycle >= CYCLES, (cycle / 1000) % OUTPUTS);
      if (flush_left != 0) begin
        flush_left--;
        if (flush_left == 0) permutation = 1'b1;
      end
    end

    for (int i = 0; i < INPUTS; i++) begin
      if (targets[i] != '0) $fatal(1, "tb_channel_xbar: input %0d not drained", i);
      for (int o = 0; o < OUTPUTS; o++) begin
        if (expected[i][o].size() != 0) begin
          $fatal(1, "tb_channel_xbar: %0d payloads lost from %0d to %0d", expected[i][o].size(), i,
                 o);
        end
      end
    end
    if (moved < CYCLES / 4) $fatal(1, "tb_channel_xbar: only %0d transfers", moved);
    if (INPUTS > 1 && max_wait == 0) $fatal(1, "tb_channel_xbar: inputs never met");
    if (INPUTS <= OUTPUTS && permutation_cycles == 0) begin
      $fatal(1, "tb_channel_xbar: no full-rate phase ran");
    end
    kind = (MULTICAST != 0) ? "multicast" : "routed";
    if (OUTPUT_REG != 0) kind = {kind, ", registered"};
    if (INPUT_SLOT != 0) kind = {kind, ", slots"};
    if (DATA_LAG != 0) kind = {kind, ", data a cycle late"};
    $display("PASS channel crossbar %0d to %0d, %s (%0d transfers, longest wait %0d)", INPUTS,
             OUTPUTS, kind, moved, max_wait);
    done = 1'b1;
  end

endmodule
