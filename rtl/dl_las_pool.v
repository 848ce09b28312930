// Iteration budget pool of every job slot
//
// Each job keeps its slack (budget less the iterations used and the final
// allowances still out in the engines), the number of its REs searching with
// a final allowance, an upper bound on what it can still hand out (the budget
// less the iterations used and one for every such RE) and the count of its
// parked REs. An RE gets the cap, the exact slack or 0 as soon as that is
// certain, and is parked otherwise. The oldest parked RE of a job may search
// up to the slack, which no earlier RE can take from it, and each cycle one
// job's oldest parked RE is decided by the same rules or has that limit
// raised, decisions first and lowest job first. The answer for the RE at the
// dl_las input is worked out a cycle ahead for every job, from the next cap
// and from the tables as this cycle's updates leave them, and registered.
// The next job and the take pick it behind the registers.
// Budgets and kills take effect in the cycle after they arrive.
`include "dl_defs.vh"

module dl_las_pool #(
    parameter N_ENGINES = 4,
    parameter N_JOBS    = `DL_NJOBS,
    parameter BUDGET_W  = `DL_BUDGET_W,
    parameter PARK_MAX  = 8 * N_ENGINES,
    parameter SEQ_W     = $clog2(PARK_MAX)
) (
    input wire clk,
    input wire rst_n,

    // budget of a job, once before its first RE
    input wire budget_valid,
    input wire [`DL_JOB_W-1:0] budget_job,
    input wire [BUDGET_W-1:0] budget_iters,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // allowance of the RE at the dl_las input, or the limit of a parked RE,
    // asked for with the job and cap that the input register takes next
    input wire [`DL_JOB_W-1:0] query_job_next,
    input wire [`DL_CAP_W-1:0] query_cap_next,
    output wire [`DL_ITERS_W-1:0] query_allowance,
    output wire query_park,
    output wire query_hold,
    output wire [SEQ_W-1:0] query_seq,

    // RE handed to an engine with its allowance
    input wire take_valid,
    input wire [`DL_JOB_W-1:0] take_job,
    input wire [`DL_ITERS_W-1:0] take_allowance,

    // RE handed to an engine parked, with its search limit
    input wire park_valid,
    input wire [`DL_JOB_W-1:0] park_job,
    input wire [`DL_CAP_W-1:0] park_cap,
    input wire [`DL_ITERS_W-1:0] park_limit,

    // oldest parked RE of a job decided, or its limit raised
    output wire resolve_valid,
    output wire resolve_final,
    output wire [`DL_JOB_W-1:0] resolve_job,
    output wire [SEQ_W-1:0] resolve_seq,
    output wire [`DL_ITERS_W-1:0] resolve_allowance,

    // RE with a final allowance out of an engine
    input wire credit_valid,
    input wire [`DL_JOB_W-1:0] credit_job,
    input wire [`DL_ITERS_W-1:0] credit_allowance,
    input wire [`DL_ITERS_W-1:0] credit_iters,

    // parked RE converged within its limit and left its engine
    input wire [N_ENGINES-1:0] leave_valid,
    input wire [N_ENGINES*`DL_JOB_W-1:0] leave_job,
    input wire [N_ENGINES*SEQ_W-1:0] leave_seq,
    input wire [N_ENGINES*`DL_ITERS_W-1:0] leave_iters,

    // jobs whose oldest parked RE left undecided this cycle
    output wire [N_JOBS-1:0] early_leave
);

  localparam JOB_W = `DL_JOB_W;
  localparam ITERS_W = `DL_ITERS_W;
  localparam CAP_W = `DL_CAP_W;
  localparam PARK_W = $clog2(PARK_MAX + 1);
  localparam [PARK_W-1:0] PARK_FULL = PARK_MAX[PARK_W-1:0];

  // An engine holds at most 16 contexts, its input buffer and two results.
  localparam ENGINE_RES = 16 + 1 + 2;
  localparam INSIDE_W = $clog2(N_ENGINES * ENGINE_RES + 1);

  // Budgets and kills are registered at the pool's edge, because both reach
  // the decision of the oldest parked RE. A budget comes long before its
  // job's first RE. dl_las hands over its kill input as it arrives, so the
  // pool clears a job in the cycle that dl_las drops the job's REs.
  reg budget_valid_reg;
  reg [JOB_W-1:0] budget_job_reg;
  reg [BUDGET_W-1:0] budget_iters_reg;
  reg kill_valid_reg;
  reg [JOB_W-1:0] kill_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      budget_valid_reg <= 1'b0;
      kill_valid_reg   <= 1'b0;
    end else begin
      budget_valid_reg <= budget_valid;
      kill_valid_reg   <= kill_valid;
    end
  end

  always @(posedge clk) begin
    budget_job_reg <= budget_job;
    budget_iters_reg <= budget_iters;
    kill_job_reg <= kill_job;
  end

  // The late charge and entry of a cycle reach only the low slack bits and
  // two flags. The slack's high bits still owe the borrow of that charge, and
  // the bound still owes one for that entry, so each job's values are
  // slack_now and bound_now below.
  reg [BUDGET_W-1:0] slack_reg[0:N_JOBS-1];
  reg [N_JOBS-1:0] slack_borrow_reg;
  reg [BUDGET_W-1:0] bound_reg[0:N_JOBS-1];
  reg [N_JOBS-1:0] bound_entered_reg;
  reg [INSIDE_W-1:0] inside_reg[0:N_JOBS-1];
  reg [PARK_W-1:0] parked_reg[0:N_JOBS-1];
  reg [SEQ_W-1:0] head_reg[0:N_JOBS-1];
  reg [CAP_W-1:0] cap_reg[0:N_JOBS-1];
  reg [ITERS_W-1:0] limit_reg[0:N_JOBS-1];

  // Decision of this cycle, formed below
  wire resolve_valid_next;
  wire resolve_final_next;
  wire [JOB_W-1:0] resolve_job_next;
  wire [SEQ_W-1:0] resolve_seq_next;
  wire [ITERS_W-1:0] resolve_allowance_next;

  // Leave stage. A parked RE that converged is taken one cycle after it left
  // its engine. If the pool decided it in that same cycle, the engine missed
  // the broadcast, so the RE is settled here like a credit of that allowance.
  reg [N_ENGINES-1:0] leave_valid_reg;
  reg [N_ENGINES*JOB_W-1:0] leave_job_reg;
  reg [N_ENGINES*SEQ_W-1:0] leave_seq_reg;
  reg [N_ENGINES*ITERS_W-1:0] leave_iters_reg;
  reg last_final_reg;
  reg [JOB_W-1:0] last_job_reg;
  reg [SEQ_W-1:0] last_seq_reg;
  reg [ITERS_W-1:0] last_allowance_reg;
  integer engine;

  always @(posedge clk) begin
    if (!rst_n) begin
      leave_valid_reg <= {N_ENGINES{1'b0}};
      last_final_reg  <= 1'b0;
    end else begin
      for (engine = 0; engine < N_ENGINES; engine = engine + 1) begin
        leave_valid_reg[engine] <= leave_valid[engine] &&
            !(kill_valid_reg && (kill_job_reg == leave_job[engine*JOB_W+:JOB_W]));
      end
      last_final_reg <= resolve_valid_next && resolve_final_next;
    end
  end

  always @(posedge clk) begin
    leave_job_reg <= leave_job;
    leave_seq_reg <= leave_seq;
    leave_iters_reg <= leave_iters;
    last_job_reg <= resolve_job_next;
    last_seq_reg <= resolve_seq_next;
    last_allowance_reg <= resolve_allowance_next;
  end

  // Engines hold different jobs' oldest REs, so at most one leave per job
  reg [N_JOBS-1:0] leave_hit;
  reg [SEQ_W-1:0] leave_seq_of[0:N_JOBS-1];
  reg [ITERS_W-1:0] leave_iters_of[0:N_JOBS-1];
  reg [N_JOBS-1:0] leave_decided;
  integer job;

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      leave_hit[job] = 1'b0;
      leave_seq_of[job] = {SEQ_W{1'b0}};
      leave_iters_of[job] = {ITERS_W{1'b0}};
      for (engine = 0; engine < N_ENGINES; engine = engine + 1) begin
        if (leave_valid_reg[engine] && (leave_job_reg[engine*JOB_W+:JOB_W] == job[JOB_W-1:0])) begin
          leave_hit[job] = 1'b1;
          leave_seq_of[job] = leave_seq_of[job] | leave_seq_reg[engine*SEQ_W+:SEQ_W];
          leave_iters_of[job] = leave_iters_of[job] | leave_iters_reg[engine*ITERS_W+:ITERS_W];
        end
      end
      leave_decided[job] = leave_hit[job] && last_final_reg &&
          (last_job_reg == job[JOB_W-1:0]) && (last_seq_reg == leave_seq_of[job]);
    end
  end

  assign early_leave = leave_hit & ~leave_decided;

  // Slack and bound with their debts paid
  localparam SLACK_HIGH_W = BUDGET_W - ITERS_W;

  reg [BUDGET_W-1:0] slack_now  [0:N_JOBS-1];
  reg [BUDGET_W-1:0] bound_now  [0:N_JOBS-1];
  reg [  N_JOBS-1:0] slack_big;
  reg [  N_JOBS-1:0] bound_zero;

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      slack_now[job] = slack_reg[job] - {{(SLACK_HIGH_W - 1) {1'b0}}, slack_borrow_reg[job], {ITERS_W{1'b0}}};
      bound_now[job] = bound_reg[job] - {{(BUDGET_W - 1) {1'b0}}, bound_entered_reg[job]};
      slack_big[job] = (slack_reg[job][BUDGET_W-1:ITERS_W] != {{(SLACK_HIGH_W - 1) {1'b0}}, slack_borrow_reg[job]});
      bound_zero[job] = (bound_reg[job] == {{(BUDGET_W - 1) {1'b0}}, bound_entered_reg[job]});
    end
  end

  // Oldest parked RE of each job. A job whose RE is leaving waits a cycle.
  reg [N_JOBS-1:0] head_final;
  reg [N_JOBS-1:0] head_raise;
  reg [ITERS_W-1:0] head_allowance[0:N_JOBS-1];
  reg [ITERS_W-1:0] head_final_allowance[0:N_JOBS-1];
  reg head_covered;
  reg head_exact;
  reg head_open;

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      head_covered = slack_big[job] || (slack_reg[job][ITERS_W-1:0] >= cap_reg[job]);
      head_exact = (inside_reg[job] == {INSIDE_W{1'b0}});
      head_open = (parked_reg[job] != {PARK_W{1'b0}}) && !leave_hit[job] &&
          !(kill_valid_reg && (kill_job_reg == job[JOB_W-1:0])) &&
          !(budget_valid_reg && (budget_job_reg == job[JOB_W-1:0]));
      head_final[job] = head_open && (head_covered || head_exact || bound_zero[job]);
      head_raise[job] = head_open && !head_final[job] &&
          (slack_big[job] || (slack_reg[job][ITERS_W-1:0] > limit_reg[job]));
      head_allowance[job] = head_covered ? cap_reg[job]
          : (head_exact || head_raise[job]) ? slack_reg[job][ITERS_W-1:0] : {ITERS_W{1'b0}};
      head_final_allowance[job] = head_covered ? cap_reg[job]
          : head_exact ? slack_reg[job][ITERS_W-1:0] : {ITERS_W{1'b0}};
    end
  end

  // Decisions first, then raises, lowest job first in each
  reg [JOB_W-1:0] final_job;
  reg [JOB_W-1:0] raise_job;
  reg final_found;
  reg raise_found;

  always @(*) begin
    final_job   = {JOB_W{1'b0}};
    raise_job   = {JOB_W{1'b0}};
    final_found = 1'b0;
    raise_found = 1'b0;
    for (job = N_JOBS - 1; job >= 0; job = job - 1) begin
      if (head_final[job]) begin
        final_job   = job[JOB_W-1:0];
        final_found = 1'b1;
      end
      if (head_raise[job]) begin
        raise_job   = job[JOB_W-1:0];
        raise_found = 1'b1;
      end
    end
  end

  wire [JOB_W-1:0] pick_job = final_found ? final_job : raise_job;

  assign resolve_valid_next = final_found || raise_found;
  assign resolve_final_next = final_found;
  assign resolve_job_next = pick_job;
  assign resolve_seq_next = head_reg[pick_job];
  assign resolve_allowance_next = head_allowance[pick_job];

  // The decision leaves the pool from registers, the last decision kept for
  // the leave stage among them.
  reg resolve_valid_reg;
  reg resolve_final_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      resolve_valid_reg <= 1'b0;
    end else begin
      resolve_valid_reg <= resolve_valid_next;
    end
  end

  always @(posedge clk) begin
    resolve_final_reg <= resolve_final_next;
  end

  assign resolve_valid = resolve_valid_reg;
  assign resolve_final = resolve_final_reg;
  assign resolve_job = last_job_reg;
  assign resolve_seq = last_seq_reg;
  assign resolve_allowance = last_allowance_reg;

  wire resolve_take = final_found && (resolve_allowance_next != {ITERS_W{1'b0}});

  // Credit stage. The bound drops by the iterations used less the one
  // already counted for the RE while it searched. A credit offered in the
  // cycle of its job's kill is dropped with the rest of the job.
  reg credit_valid_reg;
  reg [JOB_W-1:0] credit_job_reg;
  reg [ITERS_W-1:0] credit_refund_reg;
  reg [ITERS_W-1:0] credit_extra_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg <= 1'b0;
    end else begin
      credit_valid_reg <= credit_valid && !(kill_valid_reg && (kill_job_reg == credit_job));
    end
  end

  always @(posedge clk) begin
    credit_job_reg <= credit_job;
    credit_refund_reg <= credit_allowance - credit_iters;
    credit_extra_reg <= credit_iters - 1'b1;
  end

  // Update. A leave of an undecided RE uses its iterations from the slack and
  // the bound. One decided in the cycle it left gets its allowance back and
  // counts one iteration less against the bound, as a credit would.
  reg [N_JOBS-1:0] took;
  reg [N_JOBS-1:0] entered;
  reg [N_JOBS-1:0] left;
  reg [N_JOBS-1:0] parked_in;
  reg [N_JOBS-1:0] decided;
  reg [N_JOBS-1:0] raised;
  reg [ITERS_W-1:0] charge[0:N_JOBS-1];
  reg [ITERS_W-1:0] refund[0:N_JOBS-1];
  reg [ITERS_W-1:0] spent[0:N_JOBS-1];

  // The take and the decision arrive late in the cycle, so the slack and
  // the bound are first updated from registers alone. The charge then comes
  // off the low slack bits, and its borrow and the entry are kept as debts
  // of the next cycle.
  reg [BUDGET_W-1:0] slack_early[0:N_JOBS-1];
  reg [BUDGET_W-1:0] bound_early[0:N_JOBS-1];
  reg [ITERS_W:0] charge_low[0:N_JOBS-1];

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      took[job] = take_valid && (take_job == job[JOB_W-1:0]);
      entered[job] = took[job] || (resolve_take && (resolve_job_next == job[JOB_W-1:0]));
      left[job] = credit_valid_reg && (credit_job_reg == job[JOB_W-1:0]);
      parked_in[job] = park_valid && (park_job == job[JOB_W-1:0]);
      decided[job] = final_found && (resolve_job_next == job[JOB_W-1:0]);
      raised[job] = !final_found && raise_found && (resolve_job_next == job[JOB_W-1:0]);
      charge[job] = took[job] ? take_allowance : entered[job] ? resolve_allowance_next : {ITERS_W{1'b0}};
      refund[job] = left[job] ? credit_refund_reg : {ITERS_W{1'b0}};
      spent[job] = leave_hit[job] ? leave_iters_of[job] : {ITERS_W{1'b0}};

      slack_early[job] = slack_now[job]
          + {{(BUDGET_W - ITERS_W) {1'b0}}, refund[job]}
          + {{(BUDGET_W - ITERS_W) {1'b0}}, leave_decided[job] ? last_allowance_reg : {ITERS_W{1'b0}}}
          - {{(BUDGET_W - ITERS_W) {1'b0}}, spent[job]};
      charge_low[job] = {1'b0, slack_early[job][ITERS_W-1:0]} - {1'b0, charge[job]};

      bound_early[job] = bound_now[job]
          - {{(BUDGET_W - ITERS_W) {1'b0}}, left[job] ? credit_extra_reg : {ITERS_W{1'b0}}}
          - {{(BUDGET_W - ITERS_W) {1'b0}}, spent[job]}
          + {{(BUDGET_W - 1) {1'b0}}, leave_decided[job]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slack_borrow_reg  <= {N_JOBS{1'b0}};
      bound_entered_reg <= {N_JOBS{1'b0}};
      for (job = 0; job < N_JOBS; job = job + 1) begin
        slack_reg[job]  <= {BUDGET_W{1'b0}};
        bound_reg[job]  <= {BUDGET_W{1'b0}};
        inside_reg[job] <= {INSIDE_W{1'b0}};
        parked_reg[job] <= {PARK_W{1'b0}};
        head_reg[job]   <= {SEQ_W{1'b0}};
        cap_reg[job]    <= {CAP_W{1'b0}};
        limit_reg[job]  <= {ITERS_W{1'b0}};
      end
    end else begin
      for (job = 0; job < N_JOBS; job = job + 1) begin
        if (budget_valid_reg && (budget_job_reg == job[JOB_W-1:0])) begin
          slack_reg[job] <= budget_iters_reg;
          slack_borrow_reg[job] <= 1'b0;
          bound_reg[job] <= budget_iters_reg;
          bound_entered_reg[job] <= 1'b0;
          inside_reg[job] <= {INSIDE_W{1'b0}};
          parked_reg[job] <= {PARK_W{1'b0}};
          head_reg[job] <= {SEQ_W{1'b0}};
          limit_reg[job] <= {ITERS_W{1'b0}};
        end else if (kill_valid_reg && (kill_job_reg == job[JOB_W-1:0])) begin
          slack_reg[job] <= {BUDGET_W{1'b0}};
          slack_borrow_reg[job] <= 1'b0;
          bound_reg[job] <= {BUDGET_W{1'b0}};
          bound_entered_reg[job] <= 1'b0;
          inside_reg[job] <= {INSIDE_W{1'b0}};
          parked_reg[job] <= {PARK_W{1'b0}};
          head_reg[job] <= {SEQ_W{1'b0}};
          limit_reg[job] <= {ITERS_W{1'b0}};
        end else begin
          slack_reg[job] <= {slack_early[job][BUDGET_W-1:ITERS_W], charge_low[job][ITERS_W-1:0]};
          slack_borrow_reg[job] <= charge_low[job][ITERS_W];
          bound_reg[job] <= bound_early[job];
          bound_entered_reg[job] <= entered[job];
          inside_reg[job] <= inside_reg[job] + {{(INSIDE_W - 1) {1'b0}}, entered[job]}
              - {{(INSIDE_W - 1) {1'b0}}, left[job]}
              - {{(INSIDE_W - 1) {1'b0}}, leave_decided[job]};
          parked_reg[job] <= parked_reg[job] + {{(PARK_W - 1) {1'b0}}, parked_in[job]}
              - {{(PARK_W - 1) {1'b0}}, decided[job]}
              - {{(PARK_W - 1) {1'b0}}, early_leave[job]};
          if (decided[job] || early_leave[job]) begin
            head_reg[job]  <= head_reg[job] + 1'b1;
            limit_reg[job] <= {ITERS_W{1'b0}};
          end else if (raised[job]) begin
            limit_reg[job] <= resolve_allowance_next;
          end else if (parked_in[job] && (parked_reg[job] == {PARK_W{1'b0}})) begin
            limit_reg[job] <= park_limit;
          end
          if (parked_in[job]) begin
            cap_reg[job] <= park_cap;
          end
        end
      end
    end
  end

  // Query, worked out for the next job and cap. The updates that come from
  // the pool's own registers (credit, leave, settled decision) are applied to
  // each job first, and the takes, parks, decisions, budgets and kills of the
  // cycle, which arrive late, only pick among flags kept for each way they can
  // move the job. Only the low bits of the slack and the bound are added up,
  // and each job's high bits are compared with the few values that the carry
  // out of the low bits can turn into 0 or 1, so no adder of the full width is
  // on the path.
  localparam BOUND_LOW_W = (PARK_W + 1 > ITERS_W + 2) ? PARK_W + 1 : ITERS_W + 2;
  localparam BOUND_HIGH_W = BUDGET_W - BOUND_LOW_W;
  localparam [ITERS_W+1:0] SLACK_OFFSET = 1 << ITERS_W;
  localparam [BOUND_LOW_W+1:0] BOUND_OFFSET = 1 << BOUND_LOW_W;
  localparam [SLACK_HIGH_W-1:0] SLACK_HIGH_ONE = 1;
  localparam [SLACK_HIGH_W-1:0] SLACK_HIGH_TWO = 2;
  localparam [BOUND_HIGH_W-1:0] BOUND_HIGH_ONE = 1;

  reg [ITERS_W-1:0] early_slack_low[0:N_JOBS-1];
  reg [N_JOBS-1:0] early_high_zero;
  reg [N_JOBS-1:0] early_high_one;
  reg [N_JOBS-1:0] early_inside_zero;
  reg [N_JOBS-1:0] early_inside_ones;
  reg [N_JOBS-1:0] early_empty_down;
  reg [N_JOBS-1:0] early_empty;
  reg [N_JOBS-1:0] early_empty_up;
  reg [N_JOBS-1:0] early_full_down;
  reg [N_JOBS-1:0] early_full;
  reg [N_JOBS-1:0] early_full_up;
  reg [N_JOBS-1:0] early_zero_down;
  reg [N_JOBS-1:0] early_zero;
  reg [N_JOBS-1:0] early_zero_up;
  reg [N_JOBS-1:0] early_zero_taken_down;
  reg [N_JOBS-1:0] early_zero_taken;
  reg [N_JOBS-1:0] early_zero_taken_up;
  reg [SEQ_W-1:0] early_seq[0:N_JOBS-1];
  reg [ITERS_W+1:0] slack_sum;
  reg [SLACK_HIGH_W-1:0] slack_high;
  reg [SLACK_HIGH_W-1:0] slack_debt;
  reg [BOUND_LOW_W+1:0] bound_sum;
  reg [BOUND_HIGH_W-1:0] bound_high;
  reg [BOUND_LOW_W-1:0] bound_low;
  reg bound_small;
  reg [INSIDE_W-1:0] inside_early;
  reg [PARK_W-1:0] parked_early;
  reg [PARK_W-1:0] parked_down;
  reg [PARK_W-1:0] parked_up;

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      // The low slack bits carry between -1 and 2 into the high bits, offset
      // here by one so the carry reads as 0 to 3. The high bits are compared
      // with each value plus the borrow they still owe.
      slack_sum = {2'b00, slack_reg[job][ITERS_W-1:0]} + SLACK_OFFSET
          + {2'b00, refund[job]}
          + {2'b00, leave_decided[job] ? last_allowance_reg : {ITERS_W{1'b0}}}
          - {2'b00, spent[job]};
      slack_high = slack_reg[job][BUDGET_W-1:ITERS_W];
      slack_debt = {{(SLACK_HIGH_W - 1) {1'b0}}, slack_borrow_reg[job]};
      early_slack_low[job] = slack_sum[ITERS_W-1:0];
      case (slack_sum[ITERS_W+1:ITERS_W])
        2'd0: begin
          early_high_zero[job] = (slack_high == SLACK_HIGH_ONE + slack_debt);
          early_high_one[job]  = (slack_high == SLACK_HIGH_TWO + slack_debt);
        end
        2'd1: begin
          early_high_zero[job] = (slack_high == slack_debt);
          early_high_one[job]  = (slack_high == SLACK_HIGH_ONE + slack_debt);
        end
        2'd2: begin
          early_high_zero[job] = (slack_high == {SLACK_HIGH_W{1'b1}} + slack_debt);
          early_high_one[job]  = (slack_high == slack_debt);
        end
        default: begin
          early_high_zero[job] = (slack_high == ~SLACK_HIGH_ONE + slack_debt);
          early_high_one[job]  = (slack_high == {SLACK_HIGH_W{1'b1}} + slack_debt);
        end
      endcase

      inside_early = inside_reg[job] - {{(INSIDE_W - 1) {1'b0}}, left[job]}
          - {{(INSIDE_W - 1) {1'b0}}, leave_decided[job]};
      early_inside_zero[job] = (inside_early == {INSIDE_W{1'b0}});
      early_inside_ones[job] = (inside_early == {INSIDE_W{1'b1}});

      parked_early = parked_reg[job] - {{(PARK_W - 1) {1'b0}}, early_leave[job]};
      parked_down = parked_early - 1'b1;
      parked_up = parked_early + 1'b1;
      early_empty_down[job] = (parked_down == {PARK_W{1'b0}});
      early_empty[job] = (parked_early == {PARK_W{1'b0}});
      early_empty_up[job] = (parked_up == {PARK_W{1'b0}});
      early_full_down[job] = (parked_down == PARK_FULL);
      early_full[job] = (parked_early == PARK_FULL);
      early_full_up[job] = (parked_up == PARK_FULL);

      // The low bound bits carry between -1 and 1, offset by one as above,
      // and pay the entry the bound still owes. An RE entering the engines
      // takes one from the bound, which is compared as the bound against the
      // parked count plus one.
      bound_sum = {2'b00, bound_reg[job][BOUND_LOW_W-1:0]} + BOUND_OFFSET
          - {{(BOUND_LOW_W - ITERS_W + 2) {1'b0}}, left[job] ? credit_extra_reg : {ITERS_W{1'b0}}}
          - {{(BOUND_LOW_W - ITERS_W + 2) {1'b0}}, spent[job]}
          + {{(BOUND_LOW_W + 1) {1'b0}}, leave_decided[job]}
          - {{(BOUND_LOW_W + 1) {1'b0}}, bound_entered_reg[job]};
      bound_high = bound_reg[job][BUDGET_W-1:BOUND_LOW_W];
      bound_low = bound_sum[BOUND_LOW_W-1:0];
      case (bound_sum[BOUND_LOW_W+1:BOUND_LOW_W])
        2'd0: bound_small = (bound_high == BOUND_HIGH_ONE);
        2'd1: bound_small = (bound_high == {BOUND_HIGH_W{1'b0}});
        default: bound_small = (bound_high == {BOUND_HIGH_W{1'b1}});
      endcase
      early_zero_down[job] = bound_small &&
          (bound_low <= {{(BOUND_LOW_W - PARK_W) {1'b0}}, parked_down});
      early_zero[job] = bound_small &&
          (bound_low <= {{(BOUND_LOW_W - PARK_W) {1'b0}}, parked_early});
      early_zero_up[job] = bound_small &&
          (bound_low <= {{(BOUND_LOW_W - PARK_W) {1'b0}}, parked_up});
      early_zero_taken_down[job] = bound_small && (bound_low != {BOUND_LOW_W{1'b0}}) &&
          (bound_low <= {{(BOUND_LOW_W - PARK_W) {1'b0}}, parked_down} + 1'b1);
      early_zero_taken[job] = bound_small && (bound_low != {BOUND_LOW_W{1'b0}}) &&
          (bound_low <= {{(BOUND_LOW_W - PARK_W) {1'b0}}, parked_early} + 1'b1);
      early_zero_taken_up[job] = bound_small && (bound_low != {BOUND_LOW_W{1'b0}}) &&
          (bound_low <= {{(BOUND_LOW_W - PARK_W) {1'b0}}, parked_up} + 1'b1);

      // A decision and an early leave move the head and the parked count
      // the opposite ways, so the sequence number sees only a park.
      early_seq[job] = head_reg[job] + parked_reg[job][SEQ_W-1:0];
    end
  end

  // Rules on the next tables, for the RE the input register will hold. A
  // parked RE with none of its job parked ahead searches up to the slack,
  // which is below the cap here. The answer packs the allowance, the park
  // and the hold flag.
  function [ITERS_W+1:0] answer_of;
    input [ITERS_W-1:0] slack_low;
    input high_zero;
    input high_one;
    input [ITERS_W-1:0] cost;
    input enters;
    input inside_zero;
    input inside_ones;
    input empty;
    input full;
    input zero_kept;
    input zero_taken;
    input [CAP_W-1:0] cap;
    reg [ITERS_W:0] difference;
    reg high_left;
    reg covered;
    reg exact;
    reg zero;
    reg rule;
    begin
      difference = {1'b0, slack_low} - {1'b0, cost};
      high_left = difference[ITERS_W] ? !high_one : !high_zero;
      zero = enters ? zero_taken : zero_kept;
      covered = empty && (high_left || (difference[ITERS_W-1:0] >= cap));
      exact = empty && (enters ? inside_ones : inside_zero);
      rule = covered || exact || zero;
      answer_of[ITERS_W+1:2] = covered ? cap
          : (exact || (empty && !zero)) ? difference[ITERS_W-1:0] : {ITERS_W{1'b0}};
      answer_of[1] = !rule && !full;
      answer_of[0] = !rule && full;
    end
  endfunction

  // Every job's answer is worked out both with the take on it and without,
  // and the next job and the take only pick one at the end, because the
  // job select in front of the charge did not fit behind the input budget.
  reg [ITERS_W+1:0] kept_answer[0:N_JOBS-1];
  reg [ITERS_W+1:0] taken_answer[0:N_JOBS-1];
  reg [SEQ_W-1:0] job_seq[0:N_JOBS-1];
  reg job_resolve_take;
  reg job_up;
  reg job_down;
  reg job_empty;
  reg job_full;
  reg job_zero_kept;
  reg job_zero_taken;

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      job_resolve_take = decided[job] && (head_final_allowance[job] != {ITERS_W{1'b0}});
      job_up = parked_in[job] && !decided[job];
      job_down = decided[job] && !parked_in[job];
      job_empty = job_up ? early_empty_up[job] : job_down ? early_empty_down[job] : early_empty[job];
      job_full = job_up ? early_full_up[job] : job_down ? early_full_down[job] : early_full[job];
      job_zero_kept = job_up ? early_zero_up[job] : job_down ? early_zero_down[job] : early_zero[job];
      job_zero_taken = job_up ? early_zero_taken_up[job]
          : job_down ? early_zero_taken_down[job] : early_zero_taken[job];

      kept_answer[job] = answer_of(
        early_slack_low[job],
        early_high_zero[job],
        early_high_one[job],
        job_resolve_take ? head_final_allowance[job] : {ITERS_W{1'b0}},
        job_resolve_take,
        early_inside_zero[job],
        early_inside_ones[job],
        job_empty,
        job_full,
        job_zero_kept,
        job_zero_taken,
        query_cap_next
      );
      taken_answer[job] = answer_of(
        early_slack_low[job],
        early_high_zero[job],
        early_high_one[job],
        take_allowance,
        1'b1,
        early_inside_zero[job],
        early_inside_ones[job],
        job_empty,
        job_full,
        job_zero_kept,
        job_zero_taken,
        query_cap_next
      );
      job_seq[job] = early_seq[job] + {{(SEQ_W - 1) {1'b0}}, parked_in[job]};
    end
  end

  // A new budget leaves the job nothing searching or parked
  wire budget_covers = (budget_iters_reg >= {{(BUDGET_W - CAP_W) {1'b0}}, query_cap_next});
  wire [ITERS_W-1:0] budget_allowance = budget_covers ? query_cap_next : budget_iters_reg[ITERS_W-1:0];

  // Every job's answer is registered, with the take on it or not, and the
  // next job picks one behind the registers through a one-hot select. The
  // select over the jobs then sits on the output, which has room for it,
  // rather than behind the charge, which arrives late.
  reg [ITERS_W+1:0] answer_reg[0:N_JOBS-1];
  reg [N_JOBS-1:0] query_pick_reg;
  reg [SEQ_W-1:0] query_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (job = 0; job < N_JOBS; job = job + 1) begin
        answer_reg[job] <= {(ITERS_W + 2) {1'b0}};
      end
    end else begin
      for (job = 0; job < N_JOBS; job = job + 1) begin
        if (budget_valid_reg && (budget_job_reg == job[JOB_W-1:0])) begin
          answer_reg[job] <= {budget_allowance, 2'b00};
        end else if (kill_valid_reg && (kill_job_reg == job[JOB_W-1:0])) begin
          answer_reg[job] <= {(ITERS_W + 2) {1'b0}};
        end else if (took[job]) begin
          answer_reg[job] <= taken_answer[job];
        end else begin
          answer_reg[job] <= kept_answer[job];
        end
      end
    end
  end

  wire next_budget = budget_valid_reg && (budget_job_reg == query_job_next);
  wire next_kill = kill_valid_reg && (kill_job_reg == query_job_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      query_pick_reg <= {N_JOBS{1'b0}};
      query_seq_reg  <= {SEQ_W{1'b0}};
    end else begin
      for (job = 0; job < N_JOBS; job = job + 1) begin
        query_pick_reg[job] <= (query_job_next == job[JOB_W-1:0]);
      end
      query_seq_reg <= (next_budget || next_kill) ? {SEQ_W{1'b0}} : job_seq[query_job_next];
    end
  end

  reg [ITERS_W+1:0] query_answer;

  always @(*) begin
    query_answer = {(ITERS_W + 2) {1'b0}};
    for (job = 0; job < N_JOBS; job = job + 1) begin
      query_answer = query_answer | (answer_reg[job] & {(ITERS_W + 2) {query_pick_reg[job]}});
    end
  end

  assign query_allowance = query_answer[ITERS_W+1:2];
  assign query_park = query_answer[1];
  assign query_hold = query_answer[0];
  assign query_seq = query_seq_reg;

endmodule
