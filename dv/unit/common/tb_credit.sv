// Credit return and credit count tests, joined as receiver and sender of one channel.
module tb_credit #(
    parameter CREDITS = 8,
    parameter SEED = 1,
    parameter CYCLES = 20000
) (
    input      clk,
    output bit done
);

  `include "tb_random.svh"

  logic rst;
  logic count_rst;
  logic enable;
  logic free;
  logic credit;
  logic spend;
  logic available;

  // The receiver returns credits that the sender counts.
  dmsc_credit_return #(
      .CREDITS(CREDITS)
  ) u_return (
      .clk   (clk),
      .rst   (rst),
      .enable(enable),
      .free  (free),
      .credit(credit)
  );

  dmsc_credit_count #(
      .MAX(CREDITS)
  ) u_count (
      .clk      (clk),
      .rst      (count_rst),
      .credit   (credit),
      .spend    (spend),
      .available(available)
  );

  int returned;  // credits seen since enable rose
  int freed;  // entries freed since enable rose
  int sender_credits;  // model of the sender's count
  int held;  // entries held by the receiver
  int spends;
  int spend_percent;
  int free_percent;

  task automatic check_cycle();
    if (available != (sender_credits != 0)) begin
      $fatal(1, "tb_credit %0d: available %0b with %0d credits", CREDITS, available,
             sender_credits);
    end
    if (returned > CREDITS + freed) begin
      $fatal(1, "tb_credit %0d: %0d credits returned for %0d freed", CREDITS, returned, freed);
    end
    if (sender_credits + held > CREDITS) begin
      $fatal(1, "tb_credit %0d: %0d credits and %0d entries", CREDITS, sender_credits, held);
    end
  endtask

  // Inputs for the coming edge, and the model's view of that edge
  task automatic drive(bit allow_spend, bit allow_free);
    spend = allow_spend && available && random_chance(spend_percent);
    free  = allow_free && enable && held > 0 && random_chance(free_percent);
    if (credit) begin
      returned++;
      sender_credits++;
    end
    if (spend) begin
      sender_credits--;
      held++;
      spends++;
    end
    if (free) begin
      held--;
      freed++;
    end
  endtask

  task automatic restart();
    returned = 0;
    freed = 0;
    sender_credits = 0;
    held = 0;
  endtask

  task automatic expect_initial_credits();
    // Credits start within two cycles of enable and then come back to back.
    int waited = 0;
    while (!credit) begin
      @(negedge clk);
      waited++;
      if (waited > 2)
        $fatal(1, "tb_credit %0d: no credit %0d cycles after enable", CREDITS, waited);
    end
    for (int pulse = 0; pulse < CREDITS; pulse++) begin
      if (!credit) $fatal(1, "tb_credit %0d: gap after %0d initial credits", CREDITS, pulse);
      check_cycle();
      drive(1'b0, 1'b0);
      @(negedge clk);
    end
    if (credit) $fatal(1, "tb_credit %0d: more than %0d initial credits", CREDITS, CREDITS);
  endtask

  initial begin
    done = 1'b0;
    random_seed();
    rst = 1'b1;
    count_rst = 1'b1;
    enable = 1'b0;
    free = 1'b0;
    spend = 1'b0;
    spends = 0;
    spend_percent = 50;
    free_percent = 50;
    restart();
    repeat (3) @(negedge clk);

    // RESET AND ENABLE
    rst = 1'b0;
    count_rst = 1'b0;
    for (int cycle = 0; cycle < 20; cycle++) begin
      @(negedge clk);
      if (credit) $fatal(1, "tb_credit %0d: credit before enable", CREDITS);
    end
    enable = 1'b1;
    @(negedge clk);
    expect_initial_credits();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      check_cycle();
      if (cycle % 250 == 0) begin
        spend_percent = (random_below(4) == 0) ? 100 : 5 + random_below(95);
        free_percent  = (random_below(4) == 0) ? 100 : 5 + random_below(95);
      end
      drive(1'b1, 1'b1);
      @(negedge clk);

      // QUIESCE
      // With no new frees, every freed entry comes back as a credit.
      if (cycle % 2000 == 1999) begin
        spend = 1'b0;
        free_percent = 100;
        for (int settle = 0; settle < 4 * CREDITS + 8; settle++) begin
          check_cycle();
          drive(1'b0, 1'b1);
          @(negedge clk);
        end
        check_cycle();
        if (held != 0 || returned != CREDITS + freed || sender_credits != CREDITS) begin
          $fatal(1, "tb_credit %0d: after quiesce %0d returned, %0d freed, %0d credits", CREDITS,
                 returned, freed, sender_credits);
        end
      end

      // ENABLE DROP
      // The receiver's entries are discarded, and enable brings back all credits.
      if (cycle % 5000 == 2500) begin
        free   = 1'b0;
        spend  = 1'b0;
        enable = 1'b0;
        @(negedge clk);
        for (int idle = 0; idle < 5; idle++) begin
          if (idle > 0 && credit) $fatal(1, "tb_credit %0d: credit while disabled", CREDITS);
          @(negedge clk);
        end
        count_rst = 1'b1;  // the sender restarts on its own
        @(negedge clk);
        count_rst = 1'b0;
        restart();
        enable = 1'b1;
        @(negedge clk);
        expect_initial_credits();
      end

      // RESET IN TRAFFIC
      // The reset rises in a cycle with a credit pulse due, which must not leave.
      if (cycle % 5000 == 4999) begin
        spend_percent = 100;
        free_percent  = 100;
        for (int settle = 0; !credit && settle < 4 * CREDITS + 8; settle++) begin
          check_cycle();
          drive(1'b1, 1'b1);
          @(negedge clk);
        end
        if (!credit) $fatal(1, "tb_credit %0d: no credit due before the reset", CREDITS);
        rst = 1'b1;
        count_rst = 1'b1;
        spend = 1'b0;
        free = 1'b0;
        #1;
        if (credit) $fatal(1, "tb_credit %0d: credit in the first cycle of reset", CREDITS);
        @(negedge clk);
        if (credit || available) $fatal(1, "tb_credit %0d: active in reset", CREDITS);
        @(negedge clk);
        rst = 1'b0;
        count_rst = 1'b0;
        restart();
        @(negedge clk);
        expect_initial_credits();
      end
    end

    if (spends < CYCLES / 10) $fatal(1, "tb_credit %0d: only %0d spends", CREDITS, spends);
    $display("PASS credit CREDITS=%0d (%0d spends)", CREDITS, spends);
    done = 1'b1;
  end

endmodule
