// dl_las_pool as it was with the query answered combinationally, kept only
// as the reference of the retiming proof
//
// Each job keeps its slack (budget less the iterations used and the final
// allowances still out in the engines), the number of its REs searching with
// a final allowance, an upper bound on what it can still hand out (the budget
// less the iterations used and one for every such RE) and the count of its
// parked REs. An RE gets the cap, the exact slack or 0 as soon as that is
// certain, and is parked otherwise. The oldest parked RE of a job may search
// up to the slack, which no earlier RE can take from it, and each cycle one
// job's oldest parked RE is decided by the same rules or has that limit
// raised, decisions first and lowest job first.
`include "dl_defs.vh"

module dl_las_pool_ref #(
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

    // allowance of the RE at the dl_las input, or the limit of a parked RE
    input wire [`DL_JOB_W-1:0] query_job,
    input wire [`DL_CAP_W-1:0] query_cap,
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

  reg [BUDGET_W-1:0] slack_reg[0:N_JOBS-1];
  reg [BUDGET_W-1:0] bound_reg[0:N_JOBS-1];
  reg [INSIDE_W-1:0] inside_reg[0:N_JOBS-1];
  reg [PARK_W-1:0] parked_reg[0:N_JOBS-1];
  reg [SEQ_W-1:0] head_reg[0:N_JOBS-1];
  reg [CAP_W-1:0] cap_reg[0:N_JOBS-1];
  reg [ITERS_W-1:0] limit_reg[0:N_JOBS-1];

  // Query. A parked RE with none of its job parked ahead searches up to the
  // slack, which is below the cap here.
  wire [BUDGET_W-1:0] query_slack = slack_reg[query_job];
  wire [PARK_W-1:0] query_parked = parked_reg[query_job];
  wire query_none_parked = (query_parked == {PARK_W{1'b0}});
  wire query_covered = query_none_parked &&
      (query_slack >= {{(BUDGET_W - CAP_W) {1'b0}}, query_cap});
  wire query_exact = query_none_parked && (inside_reg[query_job] == {INSIDE_W{1'b0}});
  wire query_zero = (bound_reg[query_job] <= {{(BUDGET_W - PARK_W) {1'b0}}, query_parked});
  wire query_decided = query_covered || query_exact || query_zero;

  assign query_allowance = query_covered ? query_cap
      : (query_exact || (query_none_parked && !query_zero)) ? query_slack[ITERS_W-1:0]
      : {ITERS_W{1'b0}};
  assign query_park = !query_decided && (query_parked != PARK_FULL);
  assign query_hold = !query_decided && (query_parked == PARK_FULL);
  assign query_seq = head_reg[query_job] + query_parked[SEQ_W-1:0];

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
            !(kill_valid && (kill_job == leave_job[engine*JOB_W+:JOB_W]));
      end
      last_final_reg <= resolve_valid && resolve_final;
    end
  end

  always @(posedge clk) begin
    leave_job_reg <= leave_job;
    leave_seq_reg <= leave_seq;
    leave_iters_reg <= leave_iters;
    last_job_reg <= resolve_job;
    last_seq_reg <= resolve_seq;
    last_allowance_reg <= resolve_allowance;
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

  // Oldest parked RE of each job. A job whose RE is leaving waits a cycle.
  reg [N_JOBS-1:0] head_final;
  reg [N_JOBS-1:0] head_raise;
  reg [ITERS_W-1:0] head_allowance[0:N_JOBS-1];
  reg head_covered;
  reg head_exact;
  reg head_open;

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      head_covered = (slack_reg[job] >= {{(BUDGET_W - CAP_W) {1'b0}}, cap_reg[job]});
      head_exact = (inside_reg[job] == {INSIDE_W{1'b0}});
      head_open = (parked_reg[job] != {PARK_W{1'b0}}) && !leave_hit[job] &&
          !(kill_valid && (kill_job == job[JOB_W-1:0])) &&
          !(budget_valid && (budget_job == job[JOB_W-1:0]));
      head_final[job] = head_open &&
          (head_covered || head_exact || (bound_reg[job] == {BUDGET_W{1'b0}}));
      head_raise[job] = head_open && !head_final[job] &&
          (slack_reg[job] > {{(BUDGET_W - ITERS_W) {1'b0}}, limit_reg[job]});
      head_allowance[job] = head_covered ? cap_reg[job]
          : (head_exact || head_raise[job]) ? slack_reg[job][ITERS_W-1:0] : {ITERS_W{1'b0}};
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

  assign resolve_valid = final_found || raise_found;
  assign resolve_final = final_found;
  assign resolve_job = pick_job;
  assign resolve_seq = head_reg[pick_job];
  assign resolve_allowance = head_allowance[pick_job];

  wire resolve_take = final_found && (resolve_allowance != {ITERS_W{1'b0}});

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
      credit_valid_reg <= credit_valid && !(kill_valid && (kill_job == credit_job));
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

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      took[job] = take_valid && (take_job == job[JOB_W-1:0]);
      entered[job] = took[job] || (resolve_take && (resolve_job == job[JOB_W-1:0]));
      left[job] = credit_valid_reg && (credit_job_reg == job[JOB_W-1:0]);
      parked_in[job] = park_valid && (park_job == job[JOB_W-1:0]);
      decided[job] = final_found && (resolve_job == job[JOB_W-1:0]);
      raised[job] = !final_found && raise_found && (resolve_job == job[JOB_W-1:0]);
      charge[job] = took[job] ? take_allowance : entered[job] ? resolve_allowance : {ITERS_W{1'b0}};
      refund[job] = left[job] ? credit_refund_reg : {ITERS_W{1'b0}};
      spent[job] = leave_hit[job] ? leave_iters_of[job] : {ITERS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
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
        if (budget_valid && (budget_job == job[JOB_W-1:0])) begin
          slack_reg[job]  <= budget_iters;
          bound_reg[job]  <= budget_iters;
          inside_reg[job] <= {INSIDE_W{1'b0}};
          parked_reg[job] <= {PARK_W{1'b0}};
          head_reg[job]   <= {SEQ_W{1'b0}};
          limit_reg[job]  <= {ITERS_W{1'b0}};
        end else if (kill_valid && (kill_job == job[JOB_W-1:0])) begin
          slack_reg[job]  <= {BUDGET_W{1'b0}};
          bound_reg[job]  <= {BUDGET_W{1'b0}};
          inside_reg[job] <= {INSIDE_W{1'b0}};
          parked_reg[job] <= {PARK_W{1'b0}};
          head_reg[job]   <= {SEQ_W{1'b0}};
          limit_reg[job]  <= {ITERS_W{1'b0}};
        end else begin
          slack_reg[job] <= slack_reg[job]
              + {{(BUDGET_W - ITERS_W) {1'b0}}, refund[job]}
              + {{(BUDGET_W - ITERS_W) {1'b0}}, leave_decided[job] ? last_allowance_reg : {ITERS_W{1'b0}}}
              - {{(BUDGET_W - ITERS_W) {1'b0}}, charge[job]}
              - {{(BUDGET_W - ITERS_W) {1'b0}}, spent[job]};
          bound_reg[job] <= bound_reg[job]
              - {{(BUDGET_W - ITERS_W) {1'b0}}, left[job] ? credit_extra_reg : {ITERS_W{1'b0}}}
              - {{(BUDGET_W - ITERS_W) {1'b0}}, spent[job]}
              - {{(BUDGET_W - 1) {1'b0}}, entered[job]}
              + {{(BUDGET_W - 1) {1'b0}}, leave_decided[job]};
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
            limit_reg[job] <= resolve_allowance;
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

endmodule
