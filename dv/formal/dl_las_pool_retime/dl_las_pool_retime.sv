// Retiming proof of dl_las_pool at the reduced and the full size
`include "dl_defs.vh"

// Both miters see the same inputs, the reduced one the first engine's leaves.
module dl_las_pool_retime (
    input logic clk,
    input logic rst_n,
    input logic budget_valid,
    input logic [`DL_JOB_W-1:0] budget_job,
    input logic [`DL_BUDGET_W-1:0] budget_iters,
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
    input logic [3:0] leave_valid,
    input logic [4*`DL_JOB_W-1:0] leave_job,
    input logic [4*5-1:0] leave_seq,
    input logic [4*`DL_ITERS_W-1:0] leave_iters
);

  dl_las_pool_retime_size #(
      .N_ENGINES(1)
  ) u_reduced (
      .clk(clk),
      .rst_n(rst_n),
      .budget_valid(budget_valid),
      .budget_job(budget_job),
      .budget_iters(budget_iters),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .mre_accept(mre_accept),
      .mre_job(mre_job),
      .mre_cap(mre_cap),
      .take_valid(take_valid),
      .take_job(take_job),
      .take_allowance(take_allowance),
      .park_valid(park_valid),
      .park_job(park_job),
      .park_cap(park_cap),
      .park_limit(park_limit),
      .credit_valid(credit_valid),
      .credit_job(credit_job),
      .credit_allowance(credit_allowance),
      .credit_iters(credit_iters),
      .leave_valid(leave_valid[0]),
      .leave_job(leave_job[`DL_JOB_W-1:0]),
      .leave_seq(leave_seq[2:0]),
      .leave_iters(leave_iters[`DL_ITERS_W-1:0])
  );

  dl_las_pool_retime_size #(
      .N_ENGINES(4)
  ) u_full (
      .clk(clk),
      .rst_n(rst_n),
      .budget_valid(budget_valid),
      .budget_job(budget_job),
      .budget_iters(budget_iters),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .mre_accept(mre_accept),
      .mre_job(mre_job),
      .mre_cap(mre_cap),
      .take_valid(take_valid),
      .take_job(take_job),
      .take_allowance(take_allowance),
      .park_valid(park_valid),
      .park_job(park_job),
      .park_cap(park_cap),
      .park_limit(park_limit),
      .credit_valid(credit_valid),
      .credit_job(credit_job),
      .credit_allowance(credit_allowance),
      .credit_iters(credit_iters),
      .leave_valid(leave_valid),
      .leave_job(leave_job),
      .leave_seq(leave_seq),
      .leave_iters(leave_iters)
  );

endmodule
