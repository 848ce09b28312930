// Retiming miter of dl_las_pool at one size
`include "dl_defs.vh"

// Both pools see the same inputs. The dl_las input register is modelled here,
// so the new pool gets the job and cap the register takes and the reference
// gets the register itself. Reset comes in the first cycle and at will after
// it, and from the cycle after the first reset every output must match.
module dl_las_pool_retime_size #(
    parameter int N_ENGINES = 1,
    parameter int N_JOBS = `DL_NJOBS,
    parameter int BUDGET_W = `DL_BUDGET_W
) (
    input logic clk,
    input logic rst_n,
    input logic budget_valid,
    input logic [`DL_JOB_W-1:0] budget_job,
    input logic [BUDGET_W-1:0] budget_iters,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic mre_accept,
    input logic [`DL_JOB_W-1:0] mre_job,
    input logic [`DL_CAP_W-1:0] mre_cap,
    input logic take_valid,
    input logic [`DL_JOB_W-1:0] take_job,
    input logic [`DL_ITERS_W-1:0] take_allowance,
    input logic park_valid,
    input logic [`DL_JOB_W-1:0] park_job,
    input logic [`DL_CAP_W-1:0] park_cap,
    input logic [`DL_ITERS_W-1:0] park_limit,
    input logic credit_valid,
    input logic [`DL_JOB_W-1:0] credit_job,
    input logic [`DL_ITERS_W-1:0] credit_allowance,
    input logic [`DL_ITERS_W-1:0] credit_iters,
    input logic [N_ENGINES-1:0] leave_valid,
    input logic [N_ENGINES*`DL_JOB_W-1:0] leave_job,
    input logic [N_ENGINES*$clog2(8 * N_ENGINES)-1:0] leave_seq,
    input logic [N_ENGINES*`DL_ITERS_W-1:0] leave_iters
);

  localparam int PARK_MAX = 8 * N_ENGINES;
  localparam int SEQ_W = $clog2(PARK_MAX);
  localparam int JOB_W = `DL_JOB_W;
  localparam int ITERS_W = `DL_ITERS_W;

  // Input register of dl_las, without reset as there
  logic [JOB_W-1:0] in_job_reg;
  logic [`DL_CAP_W-1:0] in_cap_reg;
  wire [JOB_W-1:0] in_job_next = mre_accept ? mre_job : in_job_reg;
  wire [`DL_CAP_W-1:0] in_cap_next = mre_accept ? mre_cap : in_cap_reg;

  always_ff @(posedge clk) begin
    in_job_reg <= in_job_next;
    in_cap_reg <= in_cap_next;
  end

  // The new pool registers budgets and kills at its edge and its decision
  // at its outputs, so the reference takes the budgets and kills a cycle
  // late and its decision is compared a cycle late, while it is valid.
  logic budget_valid_reg;
  logic [JOB_W-1:0] budget_job_reg;
  logic [BUDGET_W-1:0] budget_iters_reg;
  logic kill_valid_reg;
  logic [JOB_W-1:0] kill_job_reg;

  always_ff @(posedge clk) begin
    budget_valid_reg <= rst_n && budget_valid;
    budget_job_reg <= budget_job;
    budget_iters_reg <= budget_iters;
    kill_valid_reg <= rst_n && kill_valid;
    kill_job_reg <= kill_job;
  end

  // Outputs of both pools
  logic [ITERS_W-1:0] ref_allowance;
  logic ref_park;
  logic ref_hold;
  logic [SEQ_W-1:0] ref_seq;
  logic ref_resolve_valid;
  logic ref_resolve_final;
  logic [JOB_W-1:0] ref_resolve_job;
  logic [SEQ_W-1:0] ref_resolve_seq;
  logic [ITERS_W-1:0] ref_resolve_allowance;
  logic [N_JOBS-1:0] ref_early_leave;

  logic [ITERS_W-1:0] new_allowance;
  logic new_park;
  logic new_hold;
  logic [SEQ_W-1:0] new_seq;
  logic new_resolve_valid;
  logic new_resolve_final;
  logic [JOB_W-1:0] new_resolve_job;
  logic [SEQ_W-1:0] new_resolve_seq;
  logic [ITERS_W-1:0] new_resolve_allowance;
  logic [N_JOBS-1:0] new_early_leave;

  dl_las_pool_ref #(
      .N_ENGINES(N_ENGINES),
      .N_JOBS   (N_JOBS),
      .BUDGET_W (BUDGET_W),
      .PARK_MAX (PARK_MAX),
      .SEQ_W    (SEQ_W)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .budget_valid(budget_valid_reg),
      .budget_job(budget_job_reg),
      .budget_iters(budget_iters_reg),
      .kill_valid(kill_valid_reg),
      .kill_job(kill_job_reg),
      .query_job(in_job_reg),
      .query_cap(in_cap_reg),
      .query_allowance(ref_allowance),
      .query_park(ref_park),
      .query_hold(ref_hold),
      .query_seq(ref_seq),
      .take_valid(take_valid),
      .take_job(take_job),
      .take_allowance(take_allowance),
      .park_valid(park_valid),
      .park_job(park_job),
      .park_cap(park_cap),
      .park_limit(park_limit),
      .resolve_valid(ref_resolve_valid),
      .resolve_final(ref_resolve_final),
      .resolve_job(ref_resolve_job),
      .resolve_seq(ref_resolve_seq),
      .resolve_allowance(ref_resolve_allowance),
      .credit_valid(credit_valid),
      .credit_job(credit_job),
      .credit_allowance(credit_allowance),
      .credit_iters(credit_iters),
      .leave_valid(leave_valid),
      .leave_job(leave_job),
      .leave_seq(leave_seq),
      .leave_iters(leave_iters),
      .early_leave(ref_early_leave)
  );

  dl_las_pool #(
      .N_ENGINES(N_ENGINES),
      .N_JOBS   (N_JOBS),
      .BUDGET_W (BUDGET_W),
      .PARK_MAX (PARK_MAX),
      .SEQ_W    (SEQ_W)
  ) u_new (
      .clk(clk),
      .rst_n(rst_n),
      .budget_valid(budget_valid),
      .budget_job(budget_job),
      .budget_iters(budget_iters),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .query_job_next(in_job_next),
      .query_cap_next(in_cap_next),
      .query_allowance(new_allowance),
      .query_park(new_park),
      .query_hold(new_hold),
      .query_seq(new_seq),
      .take_valid(take_valid),
      .take_job(take_job),
      .take_allowance(take_allowance),
      .park_valid(park_valid),
      .park_job(park_job),
      .park_cap(park_cap),
      .park_limit(park_limit),
      .resolve_valid(new_resolve_valid),
      .resolve_final(new_resolve_final),
      .resolve_job(new_resolve_job),
      .resolve_seq(new_resolve_seq),
      .resolve_allowance(new_resolve_allowance),
      .credit_valid(credit_valid),
      .credit_job(credit_job),
      .credit_allowance(credit_allowance),
      .credit_iters(credit_iters),
      .leave_valid(leave_valid),
      .leave_job(leave_job),
      .leave_seq(leave_seq),
      .leave_iters(leave_iters),
      .early_leave(new_early_leave)
  );

  logic ref_resolve_valid_reg;
  logic ref_resolve_final_reg;
  logic [JOB_W-1:0] ref_resolve_job_reg;
  logic [SEQ_W-1:0] ref_resolve_seq_reg;
  logic [ITERS_W-1:0] ref_resolve_allowance_reg;

  always_ff @(posedge clk) begin
    ref_resolve_valid_reg <= rst_n && ref_resolve_valid;
    ref_resolve_final_reg <= ref_resolve_final;
    ref_resolve_job_reg <= ref_resolve_job;
    ref_resolve_seq_reg <= ref_resolve_seq;
    ref_resolve_allowance_reg <= ref_resolve_allowance;
  end

  // Reset first
  logic first_reg = 1'b1;
  logic started_reg = 1'b0;

  always_ff @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) started_reg <= 1'b1;
  end

  always_comb assume (!first_reg || !rst_n);

  a_outputs_equal :
  assert property (@(posedge clk) !started_reg || (
      new_allowance == ref_allowance && new_park == ref_park && new_hold == ref_hold &&
      new_seq == ref_seq && new_resolve_valid == ref_resolve_valid_reg &&
      (!new_resolve_valid || (new_resolve_final == ref_resolve_final_reg &&
       new_resolve_job == ref_resolve_job_reg && new_resolve_seq == ref_resolve_seq_reg &&
       new_resolve_allowance == ref_resolve_allowance_reg)) &&
      new_early_leave == ref_early_leave));

  // Helper for the induction: the state both pools share is equal. The last
  // decision is loaded from the outputs in every cycle, also before the
  // first reset, and is used only while its final flag is set.
  logic tables_equal;

  always_comb begin
    tables_equal = 1'b1;
    for (int j = 0; j < N_JOBS; j++) begin
      if (u_new.slack_now[j] != u_ref.slack_reg[j] || u_new.bound_now[j] != u_ref.bound_reg[j] ||
          u_new.inside_reg[j] != u_ref.inside_reg[j] || u_new.parked_reg[j] != u_ref.parked_reg[j] ||
          u_new.head_reg[j] != u_ref.head_reg[j] || u_new.cap_reg[j] != u_ref.cap_reg[j] ||
          u_new.limit_reg[j] != u_ref.limit_reg[j])
        tables_equal = 1'b0;
    end
  end

  h_tables_equal :
  assert property (@(posedge clk) !started_reg || tables_equal);
  h_leave_equal :
  assert property (@(posedge clk) !started_reg || (
      u_new.leave_valid_reg == u_ref.leave_valid_reg && u_new.leave_job_reg == u_ref.leave_job_reg &&
      u_new.leave_seq_reg == u_ref.leave_seq_reg && u_new.leave_iters_reg == u_ref.leave_iters_reg));
  h_last_equal :
  assert property (@(posedge clk) !started_reg || (u_new.last_final_reg == u_ref.last_final_reg &&
      (!u_new.last_final_reg || (u_new.last_job_reg == u_ref.last_job_reg &&
       u_new.last_seq_reg == u_ref.last_seq_reg &&
       u_new.last_allowance_reg == u_ref.last_allowance_reg))));
  h_edge_equal :
  assert property (@(posedge clk) !started_reg || (
      u_new.budget_valid_reg == budget_valid_reg && u_new.budget_job_reg == budget_job_reg &&
      u_new.budget_iters_reg == budget_iters_reg && u_new.kill_valid_reg == kill_valid_reg &&
      u_new.kill_job_reg == kill_job_reg));
  h_credit_equal :
  assert property (@(posedge clk) !started_reg || (
      u_new.credit_valid_reg == u_ref.credit_valid_reg && u_new.credit_job_reg == u_ref.credit_job_reg &&
      u_new.credit_refund_reg == u_ref.credit_refund_reg &&
      u_new.credit_extra_reg == u_ref.credit_extra_reg));

endmodule
