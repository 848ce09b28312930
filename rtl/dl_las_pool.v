// Iteration budget pool of every job slot
//
// Each job keeps its slack (budget less the iterations used and the
// allowances still out in the engines) and the number of its REs in the
// engines. An RE gets the full cap while the slack covers it. Otherwise it
// waits until none of its job's REs is left in the engines, and then the
// slack is exactly the budget less the iterations used, which is its allowance.
`include "dl_defs.vh"

module dl_las_pool #(
    parameter N_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    // budget of a job, once before its first RE
    input wire budget_valid,
    input wire [`DL_JOB_W-1:0] budget_job,
    input wire [`DL_BUDGET_W-1:0] budget_iters,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // allowance of the RE waiting for dispatch
    input wire [`DL_JOB_W-1:0] query_job,
    input wire [`DL_CAP_W-1:0] query_cap,
    output wire [`DL_ITERS_W-1:0] query_allowance,
    output wire query_wait,

    // RE handed to an engine
    input wire take_valid,
    input wire [`DL_JOB_W-1:0] take_job,
    input wire [`DL_ITERS_W-1:0] take_allowance,

    // RE out of an engine
    input wire credit_valid,
    input wire [`DL_JOB_W-1:0] credit_job,
    input wire [`DL_ITERS_W-1:0] credit_allowance,
    input wire [`DL_ITERS_W-1:0] credit_iters
);

  localparam N_JOBS = `DL_NJOBS;
  localparam JOB_W = `DL_JOB_W;
  localparam BUDGET_W = `DL_BUDGET_W;
  localparam ITERS_W = `DL_ITERS_W;

  // An engine holds at most 16 contexts, its input buffer and two results.
  localparam INSIDE_W = $clog2(N_ENGINES * 19 + 1);

  reg [BUDGET_W-1:0] slack_reg[0:N_JOBS-1];
  reg [INSIDE_W-1:0] inside_reg[0:N_JOBS-1];

  // Query
  wire [BUDGET_W-1:0] query_slack = slack_reg[query_job];
  wire query_covered = (query_slack >= {{(BUDGET_W - `DL_CAP_W) {1'b0}}, query_cap});
  wire query_empty = (inside_reg[query_job] == {INSIDE_W{1'b0}});

  assign query_allowance = query_covered ? query_cap : query_slack[ITERS_W-1:0];
  assign query_wait = !query_covered && !query_empty;

  // Credit stage
  reg credit_valid_reg;
  reg [JOB_W-1:0] credit_job_reg;
  reg [ITERS_W-1:0] credit_refund_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_valid_reg <= 1'b0;
    end else begin
      credit_valid_reg <= credit_valid;
    end
  end

  always @(posedge clk) begin
    credit_job_reg <= credit_job;
    credit_refund_reg <= credit_allowance - credit_iters;
  end

  // Update
  integer job;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (job = 0; job < N_JOBS; job = job + 1) begin
        slack_reg[job]  <= {BUDGET_W{1'b0}};
        inside_reg[job] <= {INSIDE_W{1'b0}};
      end
    end else begin
      for (job = 0; job < N_JOBS; job = job + 1) begin
        if (budget_valid && (budget_job == job[JOB_W-1:0])) begin
          slack_reg[job]  <= budget_iters;
          inside_reg[job] <= {INSIDE_W{1'b0}};
        end else if (kill_valid && (kill_job == job[JOB_W-1:0])) begin
          slack_reg[job]  <= {BUDGET_W{1'b0}};
          inside_reg[job] <= {INSIDE_W{1'b0}};
        end else begin
          slack_reg[job] <= slack_reg[job]
              + ((credit_valid_reg && (credit_job_reg == job[JOB_W-1:0]))
                ? {{(BUDGET_W - ITERS_W) {1'b0}}, credit_refund_reg} : {BUDGET_W{1'b0}})
              - ((take_valid && (take_job == job[JOB_W-1:0]))
                ? {{(BUDGET_W - ITERS_W) {1'b0}}, take_allowance} : {BUDGET_W{1'b0}});
          inside_reg[job] <= inside_reg[job]
              + {{(INSIDE_W - 1) {1'b0}}, take_valid && (take_job == job[JOB_W-1:0])}
              - {{(INSIDE_W - 1) {1'b0}}, credit_valid_reg && (credit_job_reg == job[JOB_W-1:0])};
        end
      end
    end
  end

endmodule
