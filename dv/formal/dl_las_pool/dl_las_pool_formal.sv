// Formal wrapper of dl_las_pool: budget accounting of one tracked job
`include "dl_defs.vh"

module dl_las_pool_formal #(
    parameter int N_ENGINES = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [`DL_JOB_W-1:0] job,
    input logic budget_valid,
    input logic [`DL_JOB_W-1:0] budget_job,
    input logic [`DL_BUDGET_W-1:0] budget_iters,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic [`DL_JOB_W-1:0] query_job,
    input logic [`DL_CAP_W-1:0] query_cap,
    input logic take_valid,
    input logic credit_valid,
    input logic [`DL_JOB_W-1:0] credit_job,
    input logic [`DL_ITERS_W-1:0] credit_allowance,
    input logic [`DL_ITERS_W-1:0] credit_iters
);

  localparam int CAPACITY = 19 * N_ENGINES;
  localparam int SUM_W = `DL_BUDGET_W + 2;

  logic [`DL_ITERS_W-1:0] query_allowance;
  logic query_wait;

  dl_las_pool #(
      .N_ENGINES(N_ENGINES)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .budget_valid(budget_valid),
      .budget_job(budget_job),
      .budget_iters(budget_iters),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .query_job(query_job),
      .query_cap(query_cap),
      .query_allowance(query_allowance),
      .query_wait(query_wait),
      .take_valid(take_valid),
      .take_job(query_job),
      .take_allowance(query_allowance),
      .credit_valid(credit_valid),
      .credit_job(credit_job),
      .credit_allowance(credit_allowance),
      .credit_iters(credit_iters)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  always_comb assume (rst_n == !first_reg);

  // Tracked job, fixed for the run
  logic [`DL_JOB_W-1:0] job_reg;

  always_ff @(posedge clk) job_reg <= job;

  always_comb assume (first_reg || job == job_reg);

  // Shadow of the tracked job: budget, iterations used, allowances out and
  // REs in the engines, with a credit counted when it is offered
  logic alive;
  logic [SUM_W-1:0] budget;
  logic [SUM_W-1:0] used;
  logic [SUM_W-1:0] outstanding;
  logic [7:0] in_engines;

  wire budget_j = budget_valid && budget_job == job;
  wire kill_j = kill_valid && kill_job == job;
  wire take_j = take_valid && query_job == job;
  wire credit_j = credit_valid && credit_job == job;

  always_ff @(posedge clk) begin
    if (!rst_n || kill_j) begin
      alive <= 1'b0;
      budget <= '0;
      used <= '0;
      outstanding <= '0;
      in_engines <= '0;
    end else if (budget_j) begin
      alive <= 1'b1;
      budget <= SUM_W'(budget_iters);
      used <= '0;
      outstanding <= '0;
      in_engines <= '0;
    end else begin
      used <= used + (credit_j ? SUM_W'(credit_iters) : '0);
      outstanding <= outstanding + (take_j ? SUM_W'(query_allowance) : '0)
          - (credit_j ? SUM_W'(credit_allowance) : '0);
      in_engines <= in_engines + 8'(take_j) - 8'(credit_j);
    end
  end

  // The pool takes a credit one cycle after it is offered
  logic credit_last;
  logic [SUM_W-1:0] refund_last;

  always_ff @(posedge clk) begin
    credit_last <= rst_n && credit_j && !kill_j && !budget_j;
    refund_last <= SUM_W'(credit_allowance) - SUM_W'(credit_iters);
  end

  wire [SUM_W-1:0] slack = budget - used - outstanding;
  wire [SUM_W-1:0] seen_slack = slack - (credit_last ? refund_last : '0);
  wire [7:0] seen_engines = in_engines + 8'(credit_last);
  wire [SUM_W-1:0] cap = SUM_W'(query_cap);
  wire query_j = query_job == job && alive;

  // Engines: an RE goes in only when the pool lets it, with a non-zero
  // allowance, and comes back with at most its allowance used. Every RE left
  // in the engines still holds at least one iteration.
  always_comb begin
    assume (!take_valid || (!query_wait && query_allowance != 0));
    assume (!take_j || (alive && !budget_j && in_engines < 8'(CAPACITY)));
    assume (!budget_j || (!alive || in_engines == 0) && !kill_j);
    if (credit_j) begin
      assume (alive && !budget_j && in_engines != 0 && credit_allowance != 0);
      assume (credit_iters <= credit_allowance);
      assume (SUM_W'(credit_allowance) + SUM_W'(in_engines) - 1 <= outstanding);
      assume (in_engines != 1 || SUM_W'(credit_allowance) == outstanding);
    end
  end

  // Every allowance within the cap and within the budget
  a_within_cap :
  assert property (@(posedge clk) !rst_n || !query_j || query_wait || query_allowance <= query_cap);
  a_within_budget :
  assert property (@(posedge clk) !rst_n || !take_j ||
      used + outstanding + SUM_W'(query_allowance) <= budget);

  // A short allowance is the whole remaining budget, once no earlier RE is out
  a_short_exact :
  assert property (@(posedge clk) !rst_n || !take_j || SUM_W'(query_allowance) == cap ||
      (in_engines == 0 && SUM_W'(query_allowance) == budget - used));

  // An RE waits exactly while the slack is short of the cap and REs of its
  // job are out
  a_wait_allowed :
  assert property (@(posedge clk) !rst_n || !query_j ||
      query_wait == (seen_slack < cap && seen_engines != 0));
  a_allowance :
  assert property (@(posedge clk) !rst_n || !query_j || query_wait ||
      SUM_W'(query_allowance) == (seen_slack < cap ? seen_slack : cap));

  // Helper invariants for the induction, on the pool's own state
  logic [SUM_W-1:0] pool_slack;
  logic [7:0] pool_engines;

  always_comb begin
    pool_slack = SUM_W'(u_pool.slack_reg[job]);
    pool_engines = 8'(u_pool.inside_reg[job]);
  end

  h_slack :
  assert property (@(posedge clk) !rst_n || !alive ||
      (pool_slack == seen_slack && used + outstanding <= budget));
  h_inside :
  assert property (@(posedge clk) !rst_n || !alive || (pool_engines == seen_engines &&
      in_engines <= 8'(CAPACITY)));
  h_credit :
  assert property (@(posedge clk) !rst_n || !alive ||
      (credit_last == (u_pool.credit_valid_reg && u_pool.credit_job_reg == job) &&
       (!credit_last || SUM_W'(u_pool.credit_refund_reg) == refund_last)));
  h_idle :
  assert property (@(posedge clk) !rst_n || alive || (in_engines == 0 && outstanding == 0));
  h_outstanding :
  assert property (@(posedge clk) !rst_n || (used <= budget && outstanding <= budget &&
      outstanding >= SUM_W'(in_engines) && (in_engines != 0 || outstanding == 0) &&
      (!credit_last || refund_last <= 31)));

endmodule
