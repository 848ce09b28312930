// Formal wrapper of dl_las_pool: budget accounting and parking of one tracked job
`include "dl_defs.vh"

// The dl_las_pool proof runs this wrapper with one job slot and 8-bit budgets,
// and dl_las_pool_slots with two job slots and 6-bit budgets, so that the
// order among job slots (a_resolve_first) is proved too. Two slots with 8-bit
// budgets ran past ten minutes. Every job slot has the same logic, and a
// budget of 63 iterations still lets three REs take a cap of 16 and eight
// more park behind them.
module dl_las_pool_formal #(
    parameter int N_ENGINES = 1,
    parameter int N_JOBS = 1,
    parameter int BUDGET_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [`DL_JOB_W-1:0] job,
    input logic [`DL_CAP_W-1:0] job_cap,
    input logic budget_valid_in,
    input logic [`DL_JOB_W-1:0] budget_job_in,
    input logic [BUDGET_W-1:0] budget_iters_in,
    input logic kill_valid_in,
    input logic [`DL_JOB_W-1:0] kill_job_in,
    input logic [`DL_JOB_W-1:0] query_job_next,
    input logic [`DL_CAP_W-1:0] query_cap_next,
    input logic take_valid,
    input logic park_valid,
    input logic credit_valid,
    input logic [`DL_JOB_W-1:0] credit_job,
    input logic [`DL_ITERS_W-1:0] credit_allowance,
    input logic [`DL_ITERS_W-1:0] credit_iters,
    input logic leave_valid,
    input logic [`DL_JOB_W-1:0] leave_job,
    input logic [$clog2(8 * N_ENGINES)-1:0] leave_seq,
    input logic [`DL_ITERS_W-1:0] leave_iters
);

  localparam int CAPACITY = 19 * N_ENGINES;
  localparam int PARK_MAX = 8 * N_ENGINES;
  localparam int SEQ_W = $clog2(PARK_MAX);
  localparam int SUM_W = BUDGET_W + 2;

  // The query answers for the job and cap of the dl_las input register
  logic [`DL_JOB_W-1:0] query_job;
  logic [`DL_CAP_W-1:0] query_cap;

  always_ff @(posedge clk) begin
    query_job <= query_job_next;
    query_cap <= query_cap_next;
  end

  // The pool registers budgets and kills at its edge, so the shadow below
  // takes them a cycle after they are offered, as the pool does
  logic budget_valid;
  logic [`DL_JOB_W-1:0] budget_job;
  logic [BUDGET_W-1:0] budget_iters;
  logic kill_valid;
  logic [`DL_JOB_W-1:0] kill_job;

  always_ff @(posedge clk) begin
    budget_valid <= rst_n && budget_valid_in;
    budget_job <= budget_job_in;
    budget_iters <= budget_iters_in;
    kill_valid <= rst_n && kill_valid_in;
    kill_job <= kill_job_in;
  end

  logic [`DL_ITERS_W-1:0] query_allowance;
  logic query_park;
  logic query_hold;
  logic [SEQ_W-1:0] query_seq;
  logic [N_JOBS-1:0] early_leave;

  // The decision of this cycle, which leaves the pool registered
  logic resolve_valid_reg;
  logic [`DL_JOB_W-1:0] resolve_job_reg;
  logic [SEQ_W-1:0] resolve_seq_reg;
  logic [`DL_ITERS_W-1:0] resolve_allowance_reg;
  logic resolve_final_reg;
  wire resolve_valid = u_pool.resolve_valid_next;
  wire [`DL_JOB_W-1:0] resolve_job = u_pool.resolve_job_next;
  wire [SEQ_W-1:0] resolve_seq = u_pool.resolve_seq_next;
  wire [`DL_ITERS_W-1:0] resolve_allowance = u_pool.resolve_allowance_next;
  wire resolve_final = u_pool.resolve_final_next;

  dl_las_pool #(
      .N_ENGINES(N_ENGINES),
      .N_JOBS   (N_JOBS),
      .BUDGET_W (BUDGET_W),
      .PARK_MAX (PARK_MAX),
      .SEQ_W    (SEQ_W)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .budget_valid(budget_valid_in),
      .budget_job(budget_job_in),
      .budget_iters(budget_iters_in),
      .kill_valid(kill_valid_in),
      .kill_job(kill_job_in),
      .query_job_next(query_job_next),
      .query_cap_next(query_cap_next),
      .query_allowance(query_allowance),
      .query_park(query_park),
      .query_hold(query_hold),
      .query_seq(query_seq),
      .take_valid(take_valid),
      .take_job(query_job),
      .take_allowance(query_allowance),
      .park_valid(park_valid),
      .park_job(query_job),
      .park_cap(query_cap),
      .park_limit(query_allowance),
      .resolve_valid(resolve_valid_reg),
      .resolve_final(resolve_final_reg),
      .resolve_job(resolve_job_reg),
      .resolve_seq(resolve_seq_reg),
      .resolve_allowance(resolve_allowance_reg),
      .credit_valid(credit_valid),
      .credit_job(credit_job),
      .credit_allowance(credit_allowance),
      .credit_iters(credit_iters),
      .leave_valid(leave_valid),
      .leave_job(leave_job),
      .leave_seq(leave_seq),
      .leave_iters(leave_iters),
      .early_leave(early_leave)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  always_comb assume (rst_n == !first_reg);

  // Tracked job and its cap, fixed for the run
  logic [`DL_JOB_W-1:0] job_reg;
  logic [`DL_CAP_W-1:0] job_cap_reg;

  always_ff @(posedge clk) begin
    job_reg <= job;
    job_cap_reg <= job_cap;
  end

  // Job slots beyond the pool's own are never used
  always_comb begin
    assume (first_reg || (job == job_reg && job_cap == job_cap_reg));
    assume (job_cap != 0 && job_cap <= 16);
    assume (query_job != job || query_cap == job_cap);
    assume (job < N_JOBS && budget_job < N_JOBS && kill_job < N_JOBS && query_job < N_JOBS &&
            query_job_next < N_JOBS && credit_job < N_JOBS && leave_job < N_JOBS &&
            budget_job_in < N_JOBS && kill_job_in < N_JOBS);
  end

  // Shadow of the tracked job: budget, iterations used, final allowances out,
  // REs searching with one, REs parked, the oldest one's number and search
  // limit, with a credit or a leave counted when it is offered
  logic alive;
  logic [SUM_W-1:0] budget;
  logic [SUM_W-1:0] used;
  logic [SUM_W-1:0] outstanding;
  logic [7:0] in_engines;
  logic [7:0] parked;
  logic [SEQ_W-1:0] head;
  logic [`DL_ITERS_W-1:0] limit;

  wire budget_j = budget_valid && budget_job == job;
  wire kill_j = kill_valid && kill_job == job;
  wire take_j = take_valid && query_job == job;
  wire park_j = park_valid && query_job == job;
  wire resolve_j = resolve_valid && resolve_job == job;
  wire decide_j = resolve_valid && resolve_final && resolve_job == job;
  wire raise_j = resolve_valid && !resolve_final && resolve_job == job;
  wire decide_take_j = decide_j && resolve_allowance != 0;
  wire credit_j = credit_valid && credit_job == job;
  wire leave_j = leave_valid && leave_job == job;
  wire met_j = leave_j && decide_j && leave_seq == resolve_seq;
  wire early_j = leave_j && !met_j;
  wire enter_j = take_j || (decide_take_j && !met_j);
  wire [SUM_W-1:0] granted = take_j ? SUM_W'(query_allowance)
      : decide_take_j ? SUM_W'(resolve_allowance) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || kill_j) begin
      alive <= 1'b0;
      budget <= '0;
      used <= '0;
      outstanding <= '0;
      in_engines <= '0;
      parked <= '0;
      head <= '0;
      limit <= '0;
    end else if (budget_j) begin
      alive <= 1'b1;
      budget <= SUM_W'(budget_iters);
      used <= '0;
      outstanding <= '0;
      in_engines <= '0;
      parked <= '0;
      head <= '0;
      limit <= '0;
    end else begin
      used <= used + (credit_j ? SUM_W'(credit_iters) : '0) + (leave_j ? SUM_W'(leave_iters) : '0);
      outstanding <= outstanding + (enter_j ? granted : '0) - (credit_j ? SUM_W'(credit_allowance) : '0);
      in_engines <= in_engines + 8'(enter_j) - 8'(credit_j);
      parked <= parked + 8'(park_j) - 8'(decide_j) - 8'(early_j);
      head <= head + SEQ_W'(decide_j) + SEQ_W'(early_j);
      if (decide_j || early_j) limit <= '0;
      else if (raise_j) limit <= resolve_allowance;
      else if (park_j && parked == 0) limit <= query_allowance;
    end
  end

  // The pool takes a credit and a leave one cycle after they are offered
  logic credit_last;
  logic [SUM_W-1:0] refund_last;
  logic [SUM_W-1:0] iters_last;
  logic early_last;
  logic met_last;
  logic [SUM_W-1:0] leave_last;
  logic [SUM_W-1:0] met_allowance_last;
  logic [`DL_ITERS_W-1:0] limit_last;

  always_ff @(posedge clk) begin
    credit_last <= rst_n && credit_j && !kill_j && !budget_j;
    refund_last <= SUM_W'(credit_allowance) - SUM_W'(credit_iters);
    iters_last <= SUM_W'(credit_iters);
    early_last <= rst_n && early_j && !kill_j && !budget_j;
    met_last <= rst_n && met_j && !kill_j && !budget_j;
    leave_last <= SUM_W'(leave_iters);
    met_allowance_last <= SUM_W'(resolve_allowance);
    limit_last <= raise_j ? resolve_allowance : limit;
  end

  wire pending = early_last || met_last;
  wire [SUM_W-1:0] cap = SUM_W'(job_cap);
  wire [SUM_W-1:0] seen_slack = budget - used - outstanding - (credit_last ? refund_last : '0) +
      (pending ? leave_last : '0) - (met_last ? met_allowance_last : '0);
  wire [7:0] seen_engines = in_engines + 8'(credit_last) + 8'(met_last);
  wire [SUM_W-1:0] seen_used = used - (credit_last ? iters_last : '0) - (pending ? leave_last : '0);
  wire [SUM_W-1:0] seen_bound = budget - seen_used - SUM_W'(seen_engines);
  wire [7:0] seen_parked = parked + 8'(early_last);
  wire [SEQ_W-1:0] seen_head = head - SEQ_W'(early_last);
  wire [`DL_ITERS_W-1:0] seen_limit = early_last ? limit_last : limit;
  wire query_j = query_job == job && alive;

  // Allowance of the RE at the input by the rules, the search limit of a
  // parked one, and the decision or raise for the oldest parked RE
  wire query_cover = seen_parked == 0 && seen_slack >= cap;
  wire query_exact = seen_parked == 0 && seen_engines == 0;
  wire query_zero = seen_bound <= SUM_W'(seen_parked);
  wire query_decided = query_cover || query_exact || query_zero;
  wire [SUM_W-1:0] query_expect = query_cover ? cap : query_exact ? seen_slack : '0;
  wire [SUM_W-1:0] query_limit = seen_parked == 0 ? seen_slack : '0;
  wire head_cover = seen_slack >= cap;
  wire head_exact = seen_engines == 0;
  wire head_open = alive && seen_parked != 0 && !pending && !kill_j && !budget_j;
  wire head_ready = head_open && (head_cover || head_exact || seen_bound == 0);
  wire head_raise = head_open && !(head_cover || head_exact || seen_bound == 0) &&
      seen_slack > SUM_W'(seen_limit);
  wire [SUM_W-1:0] head_expect = head_cover ? cap : head_exact ? seen_slack : '0;

  // Engines: an RE goes in with a non-zero allowance or parked, only as the
  // pool says, and comes back with at most its allowance used and at least
  // one iteration. Every RE left in the engines still holds an iteration. A
  // parked RE leaves early only as the oldest of its job, converged within
  // its limit.
  always_comb begin
    assume (!take_valid || (!query_park && !query_hold && query_allowance != 0));
    assume (!park_valid || query_park);
    assume (!(take_valid && park_valid));
    assume (!(take_j || park_j) || (alive && !budget_j && 32'(in_engines) + 32'(parked) < CAPACITY));
    assume (!budget_j || ((!alive || (in_engines == 0 && parked == 0)) && !kill_j));
    if (credit_j) begin
      assume (alive && !budget_j && in_engines != 0 && credit_allowance != 0);
      assume (credit_iters != 0 && credit_iters <= credit_allowance);
      assume (SUM_W'(credit_allowance) + SUM_W'(in_engines) - 1 <= outstanding);
      assume (in_engines != 1 || SUM_W'(credit_allowance) == outstanding);
    end
    if (leave_j) begin
      assume (alive && !budget_j && parked != 0 && leave_seq == head);
      assume (leave_iters != 0 && leave_iters <= limit);
    end
  end

  // Every allowance and limit within the cap and within the budget
  a_within_cap :
  assert property (@(posedge clk) !rst_n || ((!query_j || query_hold ||
      query_allowance <= query_cap) && (!resolve_j || resolve_allowance <= job_cap)));
  a_within_budget :
  assert property (@(posedge clk) !rst_n || !(take_j || decide_take_j) ||
      used + outstanding + granted <= budget);
  a_limit_within_budget :
  assert property (@(posedge clk) !rst_n ||
      ((!(park_j && parked == 0) || used + outstanding + SUM_W'(query_allowance) <= budget) &&
       (!raise_j || used + outstanding + SUM_W'(resolve_allowance) <= budget)));

  // A short allowance is the whole remaining budget, once no earlier RE is out
  a_short_exact :
  assert property (@(posedge clk) !rst_n || !(take_j || decide_take_j) || granted == cap ||
      (in_engines == 0 && granted == budget - used));

  // A zero allowance leaves nothing that the REs ahead could fail to use
  a_zero_sound :
  assert property (@(posedge clk) !rst_n || ((!query_j || query_park || query_hold ||
      query_allowance != 0 || budget - used - SUM_W'(in_engines) <= SUM_W'(parked)) &&
      (!decide_j || resolve_allowance != 0 || budget - used - SUM_W'(in_engines) == 0)));

  // An RE is parked exactly when no rule decides it and its job has room, with
  // the slack as its limit when none of its job is parked ahead
  a_wait_allowed :
  assert property (@(posedge clk) !rst_n || !query_j ||
      (query_park == (!query_decided && seen_parked < PARK_MAX) &&
       query_hold == (!query_decided && seen_parked >= PARK_MAX)));
  a_allowance :
  assert property (@(posedge clk) !rst_n || !query_j || !query_decided ||
      SUM_W'(query_allowance) == query_expect);
  a_limit :
  assert property (@(posedge clk) !rst_n || !query_j || !query_park ||
      SUM_W'(query_allowance) == query_limit);
  a_seq :
  assert property (@(posedge clk) !rst_n || !query_j || query_seq == head + SEQ_W'(parked));

  // The oldest parked RE is decided by the same rules, in order, and no
  // later than any job above it. Its limit is raised to the slack only when
  // no job can be decided and none below it can be raised.
  a_resolve :
  assert property (@(posedge clk) !rst_n || !decide_j ||
      (head_ready && resolve_seq == head && SUM_W'(resolve_allowance) == head_expect));
  a_raise :
  assert property (@(posedge clk) !rst_n || !raise_j ||
      (head_raise && resolve_seq == head && SUM_W'(resolve_allowance) == seen_slack));
  a_resolve_first :
  assert property (@(posedge clk) !rst_n ||
      ((!head_ready || (resolve_valid && resolve_final && resolve_job <= job)) &&
       (!head_raise || (resolve_valid && (resolve_final || resolve_job <= job)))));
  a_early_counted :
  assert property (@(posedge clk) !rst_n || early_leave[job] == early_last);

  // The decision leaves the pool one cycle after it is made
  logic resolve_last;
  logic resolve_final_last;
  logic [`DL_JOB_W-1:0] resolve_job_last;
  logic [SEQ_W-1:0] resolve_seq_last;
  logic [`DL_ITERS_W-1:0] resolve_allowance_last;

  always_ff @(posedge clk) begin
    resolve_last <= rst_n && resolve_valid;
    resolve_final_last <= resolve_final;
    resolve_job_last <= resolve_job;
    resolve_seq_last <= resolve_seq;
    resolve_allowance_last <= resolve_allowance;
  end

  a_resolve_registered :
  assert property (@(posedge clk) !rst_n || (resolve_valid_reg == resolve_last &&
      (!resolve_last || (resolve_final_reg == resolve_final_last && resolve_job_reg == resolve_job_last &&
       resolve_seq_reg == resolve_seq_last && resolve_allowance_reg == resolve_allowance_last))));

  // Helper invariants for the induction, on the pool's own state
  logic [SUM_W-1:0] pool_slack;
  logic [SUM_W-1:0] pool_bound;
  logic [7:0] pool_engines;
  logic [7:0] pool_parked;
  logic [SEQ_W-1:0] pool_head;
  logic [`DL_CAP_W-1:0] pool_cap;
  logic [`DL_ITERS_W-1:0] pool_limit;
  logic pool_leave;

  always_comb begin
    pool_head = u_pool.head_reg[job];
    pool_cap = u_pool.cap_reg[job];
    pool_limit = u_pool.limit_reg[job];
    pool_slack = SUM_W'(u_pool.slack_now[job]);
    pool_bound = SUM_W'(u_pool.bound_now[job]);
    pool_engines = 8'(u_pool.inside_reg[job]);
    pool_parked = 8'(u_pool.parked_reg[job]);
    pool_leave = u_pool.leave_valid_reg[0] && u_pool.leave_job_reg == job;
  end

  h_slack :
  assert property (@(posedge clk) !rst_n || !alive ||
      (pool_slack == seen_slack && pool_bound == seen_bound && used + outstanding <= budget &&
       seen_slack <= seen_bound &&
       (parked == 0 || (used + outstanding + SUM_W'(limit) <= budget &&
                        SUM_W'(limit) <= seen_slack && limit < job_cap))));
  h_inside :
  assert property (@(posedge clk) !rst_n || !alive || (pool_engines == seen_engines &&
      32'(in_engines) + 32'(parked) <= CAPACITY));
  h_parked :
  assert property (@(posedge clk) !rst_n || (pool_parked == seen_parked && pool_head == seen_head &&
      seen_parked <= PARK_MAX && (seen_parked == 0 || pool_cap == job_cap)));
  h_limit :
  assert property (@(posedge clk) !rst_n || (pool_limit == seen_limit && (parked != 0 || limit == 0) &&
      (seen_parked != 0 || pool_limit == 0) && (!pending || limit == 0)));
  h_edge :
  assert property (@(posedge clk) !rst_n || (u_pool.budget_valid_reg == budget_valid &&
      u_pool.kill_valid_reg == kill_valid && u_pool.budget_job_reg == budget_job &&
      u_pool.budget_iters_reg == budget_iters && u_pool.kill_job_reg == kill_job));
  h_credit :
  assert property (@(posedge clk) !rst_n ||
      (credit_last == (u_pool.credit_valid_reg && u_pool.credit_job_reg == job) &&
       (!credit_last || (SUM_W'(u_pool.credit_refund_reg) == refund_last &&
        SUM_W'(u_pool.credit_extra_reg) == iters_last - 1))));
  h_leave :
  assert property (@(posedge clk) !rst_n || ((pool_leave == pending) && !(early_last && met_last) &&
      (!pending || (SUM_W'(u_pool.leave_iters_reg) == leave_last &&
       u_pool.leave_decided[job] == met_last)) &&
      (!early_last || u_pool.leave_seq_reg == seen_head) &&
      (!met_last || SUM_W'(u_pool.last_allowance_reg) == met_allowance_last)));
  h_idle :
  assert property (@(posedge clk) !rst_n || alive || (in_engines == 0 && outstanding == 0 &&
      parked == 0 && pool_slack == 0 && pool_bound == 0 && pool_engines == 0 && !credit_last &&
      !pending && limit == 0));
  h_outstanding :
  assert property (@(posedge clk) !rst_n || (used <= budget && outstanding <= budget &&
      outstanding >= SUM_W'(in_engines) && (in_engines != 0 || outstanding == 0)));
  h_credit_last :
  assert property (@(posedge clk) !rst_n || !credit_last || (refund_last <= 31 && iters_last >= 1 &&
      iters_last <= 31 && iters_last <= used));
  h_leave_last :
  assert property (@(posedge clk) !rst_n || !pending || (leave_last >= 1 && leave_last <= 31 &&
      leave_last + (credit_last ? iters_last : '0) <= used));
  h_met_last :
  assert property (@(posedge clk) !rst_n || !met_last ||
      (met_allowance_last >= leave_last && met_allowance_last <= 16));
  h_early_last :
  assert property (@(posedge clk) !rst_n || !early_last || leave_last <= SUM_W'(limit_last));

endmodule
