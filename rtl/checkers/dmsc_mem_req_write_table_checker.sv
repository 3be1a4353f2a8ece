// Assertions on the pending-write table and its per-address chains.
module dmsc_mem_req_write_table_checker #(
    parameter WRITE_TABLE = 8
) (
    input                                                     clk,
    input                                                     rst,
    input                                                     alloc_valid,
    input                                                     free_entry_found,
    input                                                     issue_fire,
    input [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] issue_index,
    input                                                     grant_valid_reg,
    input [                                  WRITE_TABLE-1:0] grant_select_reg,
    input                                                     pick_valid_reg,
    input [                                  WRITE_TABLE-1:0] pick_select_reg,
    input [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] pick_index_reg,
    input                                                     free_valid,
    input [((WRITE_TABLE > 1) ? $clog2(WRITE_TABLE) : 1)-1:0] free_index,
    input [                                  WRITE_TABLE-1:0] free_select,
    input [                                  WRITE_TABLE-1:0] valid_reg,
    input [                                  WRITE_TABLE-1:0] issued_reg,
    input [                                  WRITE_TABLE-1:0] waiting_reg,
    input [                                  WRITE_TABLE-1:0] tail_reg,
    input [                                             41:0] la_reg          [WRITE_TABLE],
    input                                                     supersede_valid,
    input [                                             41:0] supersede_la,
    input [                                  WRITE_TABLE-1:0] superseded_reg
);

  // ONE WRITE PER ADDRESS
  // Among the entries of one address, at most one is issued, at most one is not waiting
  // and exactly one is the tail.
  logic chain_error;

  always_comb begin
    chain_error = 1'b0;
    for (int first = 0; first < WRITE_TABLE; first++) begin
      int issued;
      int running;
      int tails;
      issued  = 0;
      running = 0;
      tails   = 0;
      if (valid_reg[first]) begin
        for (int second = 0; second < WRITE_TABLE; second++) begin
          if (valid_reg[second] && la_reg[second] == la_reg[first]) begin
            issued += int'(issued_reg[second]);
            running += int'(!waiting_reg[second]);
            tails += int'(tail_reg[second]);
          end
        end
        if (issued > 1 || running > 1 || tails != 1) chain_error = 1'b1;
      end
    end
  end

  a_one_write_per_address :
  assert property (@(posedge clk) disable iff (rst) !chain_error);

  // ENTRY LIFE
  a_alloc_room :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> free_entry_found);

  a_issue_once :
  assert property (@(posedge clk) disable iff (rst) issue_fire |-> valid_reg[issue_index] &&
      !issued_reg[issue_index] && !waiting_reg[issue_index]);

  a_pick_ready :
  assert property (@(posedge clk) disable iff (rst) pick_valid_reg |-> valid_reg[pick_index_reg] &&
      !issued_reg[pick_index_reg] && !waiting_reg[pick_index_reg]);

  // ISSUE SELECT
  // The registered grant names one ready entry, and the pick keeps its one-hot and its index
  // in step.
  a_grant_ready :
  assert property (@(posedge clk) disable iff (rst) grant_valid_reg |-> $onehot(
      grant_select_reg
  ) && (grant_select_reg & ~(valid_reg & ~issued_reg & ~waiting_reg)) == '0);

  a_grant_empty :
  assert property (@(posedge clk) disable iff (rst) !grant_valid_reg |-> grant_select_reg == '0);

  a_pick_select :
  assert property (@(posedge clk) disable iff (rst) pick_select_reg ==
      (pick_valid_reg ? WRITE_TABLE'(1) << pick_index_reg : '0));

  a_grant_not_picked :
  assert property (@(posedge clk) disable iff (rst) (grant_select_reg & pick_select_reg) == '0);

  a_free_issued :
  assert property (@(posedge clk) disable iff (rst) free_valid |-> valid_reg[free_index] &&
      issued_reg[free_index]);

  a_free_select :
  assert property (@(posedge clk) disable iff (rst) free_select ==
      (free_valid ? WRITE_TABLE'(1) << free_index : '0));

  // SUPERSEDED WRITES
  // A host's whole-line write marks every write of its line that stays in the table.
  logic [WRITE_TABLE-1:0] older_writes;

  always_comb begin
    for (int entry = 0; entry < WRITE_TABLE; entry++) begin
      older_writes[entry] = supersede_valid && valid_reg[entry] && !free_select[entry] &&
          la_reg[entry] == supersede_la;
    end
  end

  a_supersede_marks :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> (superseded_reg & $past(
      older_writes
  )) == $past(
      older_writes
  ));

  a_waiting_not_issued :
  assert property (@(posedge clk) disable iff (rst) (valid_reg & waiting_reg & issued_reg) == '0);

endmodule

bind dmsc_mem_req_write_table dmsc_mem_req_write_table_checker #(
    .WRITE_TABLE(WRITE_TABLE)
) u_checker (.*);
