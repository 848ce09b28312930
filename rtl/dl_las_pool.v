// Iteration budget pool of every job slot
//
// Each job keeps its slack (budget less the iterations used and the
// allowances still out in the engines), the number of its REs searching, an
// upper bound on what it can still hand out (the budget less the iterations
// used and one for every RE searching) and the count of its parked REs. An RE
// gets the cap, the exact slack or 0 as soon as that is certain, and is parked
// otherwise. Each cycle the oldest parked RE of one job is decided by the same
// rules, lowest job first.
`include "dl_defs.vh"

module dl_las_pool #(
    parameter N_ENGINES = 4,
    parameter PARK_MAX  = 8 * N_ENGINES,
    parameter SEQ_W     = $clog2(PARK_MAX)
) (
    input wire clk,
    input wire rst_n,

    // budget of a job, once before its first RE
    input wire budget_valid,
    input wire [`DL_JOB_W-1:0] budget_job,
    input wire [`DL_BUDGET_W-1:0] budget_iters,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // allowance of the RE at the dl_las input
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

    // RE handed to an engine parked
    input wire park_valid,
    input wire [`DL_JOB_W-1:0] park_job,
    input wire [`DL_CAP_W-1:0] park_cap,

    // oldest parked RE of a job decided
    output wire resolve_valid,
    output wire [`DL_JOB_W-1:0] resolve_job,
    output wire [SEQ_W-1:0] resolve_seq,
    output wire [`DL_ITERS_W-1:0] resolve_allowance,

    // RE with an allowance out of an engine
    input wire credit_valid,
    input wire [`DL_JOB_W-1:0] credit_job,
    input wire [`DL_ITERS_W-1:0] credit_allowance,
    input wire [`DL_ITERS_W-1:0] credit_iters
);

  localparam N_JOBS = `DL_NJOBS;
  localparam JOB_W = `DL_JOB_W;
  localparam BUDGET_W = `DL_BUDGET_W;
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

  // Query
  wire [BUDGET_W-1:0] query_slack = slack_reg[query_job];
  wire [PARK_W-1:0] query_parked = parked_reg[query_job];
  wire query_none_parked = (query_parked == {PARK_W{1'b0}});
  wire query_covered = query_none_parked &&
      (query_slack >= {{(BUDGET_W - CAP_W) {1'b0}}, query_cap});
  wire query_exact = query_none_parked && (inside_reg[query_job] == {INSIDE_W{1'b0}});
  wire query_zero = (bound_reg[query_job] <= {{(BUDGET_W - PARK_W) {1'b0}}, query_parked});
  wire query_decided = query_covered || query_exact || query_zero;

  assign query_allowance = query_covered ? query_cap
      : query_exact ? query_slack[ITERS_W-1:0] : {ITERS_W{1'b0}};
  assign query_park = !query_decided && (query_parked != PARK_FULL);
  assign query_hold = !query_decided && (query_parked == PARK_FULL);
  assign query_seq = head_reg[query_job] + query_parked[SEQ_W-1:0];

  // Oldest parked RE of each job
  reg [N_JOBS-1:0] head_ready;
  reg [ITERS_W-1:0] head_allowance[0:N_JOBS-1];
  integer job;

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      head_ready[job] = (parked_reg[job] != {PARK_W{1'b0}}) &&
          ((slack_reg[job] >= {{(BUDGET_W - CAP_W) {1'b0}}, cap_reg[job]}) ||
           (inside_reg[job] == {INSIDE_W{1'b0}}) || (bound_reg[job] == {BUDGET_W{1'b0}})) &&
          !(kill_valid && (kill_job == job[JOB_W-1:0])) &&
          !(budget_valid && (budget_job == job[JOB_W-1:0]));
      head_allowance[job] = (slack_reg[job] >= {{(BUDGET_W - CAP_W) {1'b0}}, cap_reg[job]}) ?
          cap_reg[job] : (inside_reg[job] == {INSIDE_W{1'b0}}) ? slack_reg[job][ITERS_W-1:0]
          : {ITERS_W{1'b0}};
    end
  end

  // Lowest job first
  reg [JOB_W-1:0] pick_job;
  reg pick_found;

  always @(*) begin
    pick_job   = {JOB_W{1'b0}};
    pick_found = 1'b0;
    for (job = N_JOBS - 1; job >= 0; job = job - 1) begin
      if (head_ready[job]) begin
        pick_job   = job[JOB_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  assign resolve_valid = pick_found;
  assign resolve_job = pick_job;
  assign resolve_seq = head_reg[pick_job];
  assign resolve_allowance = head_allowance[pick_job];

  wire resolve_take = resolve_valid && (resolve_allowance != {ITERS_W{1'b0}});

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

  // Update
  reg [N_JOBS-1:0] took;
  reg [N_JOBS-1:0] entered;
  reg [N_JOBS-1:0] left;
  reg [N_JOBS-1:0] parked_in;
  reg [N_JOBS-1:0] parked_out;
  reg [ITERS_W-1:0] charge[0:N_JOBS-1];

  always @(*) begin
    for (job = 0; job < N_JOBS; job = job + 1) begin
      took[job] = take_valid && (take_job == job[JOB_W-1:0]);
      entered[job] = took[job] || (resolve_take && (resolve_job == job[JOB_W-1:0]));
      left[job] = credit_valid_reg && (credit_job_reg == job[JOB_W-1:0]);
      parked_in[job] = park_valid && (park_job == job[JOB_W-1:0]);
      parked_out[job] = resolve_valid && (resolve_job == job[JOB_W-1:0]);
      charge[job] = took[job] ? take_allowance : entered[job] ? resolve_allowance : {ITERS_W{1'b0}};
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
      end
    end else begin
      for (job = 0; job < N_JOBS; job = job + 1) begin
        if (budget_valid && (budget_job == job[JOB_W-1:0])) begin
          slack_reg[job]  <= budget_iters;
          bound_reg[job]  <= budget_iters;
          inside_reg[job] <= {INSIDE_W{1'b0}};
          parked_reg[job] <= {PARK_W{1'b0}};
          head_reg[job]   <= {SEQ_W{1'b0}};
        end else if (kill_valid && (kill_job == job[JOB_W-1:0])) begin
          slack_reg[job]  <= {BUDGET_W{1'b0}};
          bound_reg[job]  <= {BUDGET_W{1'b0}};
          inside_reg[job] <= {INSIDE_W{1'b0}};
          parked_reg[job] <= {PARK_W{1'b0}};
          head_reg[job]   <= {SEQ_W{1'b0}};
        end else begin
          slack_reg[job] <= slack_reg[job]
              + {{(BUDGET_W - ITERS_W) {1'b0}}, left[job] ? credit_refund_reg : {ITERS_W{1'b0}}}
              - {{(BUDGET_W - ITERS_W) {1'b0}}, charge[job]};
          bound_reg[job] <= bound_reg[job]
              - {{(BUDGET_W - ITERS_W) {1'b0}}, left[job] ? credit_extra_reg : {ITERS_W{1'b0}}}
              - {{(BUDGET_W - 1) {1'b0}}, entered[job]};
          inside_reg[job] <= inside_reg[job] + {{(INSIDE_W - 1) {1'b0}}, entered[job]}
              - {{(INSIDE_W - 1) {1'b0}}, left[job]};
          parked_reg[job] <= parked_reg[job] + {{(PARK_W - 1) {1'b0}}, parked_in[job]}
              - {{(PARK_W - 1) {1'b0}}, parked_out[job]};
          if (parked_out[job]) begin
            head_reg[job] <= head_reg[job] + 1'b1;
          end
          if (parked_in[job]) begin
            cap_reg[job] <= park_cap;
          end
        end
      end
    end
  end

endmodule
