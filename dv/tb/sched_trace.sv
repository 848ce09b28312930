// Scheduler trace for the sharing analysis, printed with +SCHED_TRACE
`include "dl_defs.vh"

module dl_jobq_sched_trace #(
    parameter int DEFICIT_W = 30,
    parameter longint DEFICIT_CAP = 0,
    parameter longint CREDIT_CYCLE = 3360
) (
    input logic clk,
    input logic rst_n,
    input logic [`DL_NCELLS-1:0] cell_in_flight,
    input logic [`DL_WEIGHT_W-1:0] weight_reg[`DL_NCELLS],
    input logic refill,
    input logic signed [DEFICIT_W+1:0] deficit_sum[`DL_NCELLS],
    input logic signed [DEFICIT_W-1:0] deficit_reg[`DL_NCELLS],
    input logic [`DL_NCELLS-1:0] turn_req,
    input logic pick_take,
    input logic [`DL_CELL_W-1:0] pick_cell
);

  bit enabled;
  longint cycle;
  longint rounds;
  longint lost[`DL_NCELLS];
  longint lost_asking[`DL_NCELLS];
  longint capped_asking[`DL_NCELLS];
  longint capped_quiet[`DL_NCELLS];

  initial enabled = $test$plusargs("SCHED_TRACE");

  // Credit and charge are printed in cycles, lost credit as the charge it was worth
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle  <= 0;
      rounds <= 0;
      for (int n = 0; n < `DL_NCELLS; n++) begin
        lost[n] <= 0;
        lost_asking[n] <= 0;
        capped_asking[n] <= 0;
        capped_quiet[n] <= 0;
      end
    end else if (enabled) begin
      cycle <= cycle + 1;
      if (refill) rounds <= rounds + 1;

      for (int n = 0; n < `DL_NCELLS; n++) begin
        if (cell_in_flight[n] && deficit_sum[n] > DEFICIT_CAP) begin
          lost[n] <= lost[n] + (deficit_sum[n] - DEFICIT_CAP) * weight_reg[n];
          if (turn_req[n]) lost_asking[n] <= lost_asking[n] + (deficit_sum[n] - DEFICIT_CAP) * weight_reg[n];
        end
        if (cell_in_flight[n] && deficit_reg[n] == DEFICIT_CAP) begin
          if (turn_req[n]) capped_asking[n] <= capped_asking[n] + 1;
          else capped_quiet[n] <= capped_quiet[n] + 1;
        end
      end

      if (pick_take) begin
        $write("STRACE pick %0d %0d rounds %0d asking %b credit", cycle, pick_cell, rounds, turn_req);
        for (int n = 0; n < `DL_NCELLS; n++) $write(" %0d", deficit_reg[n] / CREDIT_CYCLE);
        $write(" lost");
        for (int n = 0; n < `DL_NCELLS; n++) $write(" %0d", lost[n] / CREDIT_CYCLE);
        $write(" lost_asking");
        for (int n = 0; n < `DL_NCELLS; n++) $write(" %0d", lost_asking[n] / CREDIT_CYCLE);
        $write(" capped_asking");
        for (int n = 0; n < `DL_NCELLS; n++) $write(" %0d", capped_asking[n]);
        $write(" capped_quiet");
        for (int n = 0; n < `DL_NCELLS; n++) $write(" %0d", capped_quiet[n]);
        $display("");
      end
    end
  end

endmodule

module dl_jobq_cell_trace (
    input logic clk,
    input logic rst_n,
    input logic [`DL_CELL_W-1:0] cell_index,
    input logic grant_fetch,
    input logic check_pass,
    input logic blk_taken,
    input logic blk_last,
    input logic cmp_ack,
    input logic slot_ready,
    input logic turn_taken
);

  bit enabled;
  longint cycle;

  initial enabled = $test$plusargs("SCHED_TRACE");

  // Job boundaries of each cell
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else if (enabled) begin
      cycle <= cycle + 1;
      if (grant_fetch) $display("CTRACE fetch %0d %0d", cycle, cell_index);
      if (check_pass) $display("CTRACE setup %0d %0d", cycle, cell_index);
      if (turn_taken) $display("CTRACE turn %0d %0d", cycle, cell_index);
      if (blk_taken && blk_last) $display("CTRACE admit_end %0d %0d", cycle, cell_index);
      if (cmp_ack && slot_ready) $display("CTRACE complete %0d %0d", cycle, cell_index);
    end
  end

endmodule

bind dl_jobq_sched dl_jobq_sched_trace #(
    .DEFICIT_W(DEFICIT_W),
    .DEFICIT_CAP(DEFICIT_CAP),
    .CREDIT_CYCLE(N_ENGINES * WEIGHT_LCM)
) u_dl_jobq_sched_trace (
    .clk(clk),
    .rst_n(rst_n),
    .cell_in_flight(cell_in_flight),
    .weight_reg(weight_reg),
    .refill(refill),
    .deficit_sum(deficit_sum),
    .deficit_reg(deficit_reg),
    .turn_req(turn_req),
    .pick_take(pick_take),
    .pick_cell(pick_cell)
);

bind dl_jobq_cell dl_jobq_cell_trace u_dl_jobq_cell_trace (
    .clk(clk),
    .rst_n(rst_n),
    .cell_index(cell_index),
    .grant_fetch(grant_fetch),
    .check_pass(check_pass),
    .blk_taken(blk_taken),
    .blk_last(blk_last),
    .cmp_ack(cmp_ack),
    .slot_ready(slot_ready),
    .turn_taken(turn_taken)
);
