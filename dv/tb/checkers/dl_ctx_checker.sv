// Bound assertions of the dl_las_engine contexts: occupancy, leaving and kills
`include "dl_defs.vh"

module dl_ctx_checker (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic buf_valid_reg,
    input logic buf_killed,
    input logic insert,
    input logic emit,
    input logic [3:0] wb_ctx,
    input logic [15:0] ctx_valid_reg,
    input logic [16*`DL_JOB_W-1:0] ctx_jobs,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job
);

  localparam int N_CTX = 16;

  // Contexts cleared by a kill in this cycle
  logic [N_CTX-1:0] kill_hit;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      kill_hit[c] = kill_valid && ctx_valid_reg[c] &&
          ctx_jobs[c*`DL_JOB_W+:`DL_JOB_W] == kill_job && !(insert && wb_ctx == 4'(c));
    end
  end

  // A context takes an RE only while it is free or its RE leaves in that cycle
  a_ctx_single :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> !ctx_valid_reg[wb_ctx] || emit);

  // The leaving RE is never one its job's kill has just cleared
  a_ctx_emit_live :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> ctx_valid_reg[wb_ctx] && !kill_hit[wb_ctx]);

  // Every RE taken is in the input register or in one context until it
  // leaves for the output queue or is dropped by a kill, exactly once
  int held;
  int flow;

  always_comb begin
    held = int'(buf_valid_reg) + $countones(ctx_valid_reg);
    flow = int'(accept) - int'(emit) - int'(buf_valid_reg && buf_killed) - $countones(kill_hit);
  end

  logic started;

  always_ff @(posedge clk) started <= rst_n;

  a_ctx_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !started) held == $past(held + flow));

  // A kill leaves no context of its job holding an RE
  logic kill_last;
  logic [`DL_JOB_W-1:0] kill_job_last;
  logic kill_cleared;

  always_ff @(posedge clk) begin
    kill_last <= rst_n && kill_valid;
    kill_job_last <= kill_job;
  end

  always_comb begin
    kill_cleared = 1'b1;
    for (int c = 0; c < N_CTX; c++) begin
      if (ctx_valid_reg[c] && ctx_jobs[c*`DL_JOB_W+:`DL_JOB_W] == kill_job_last) kill_cleared = 1'b0;
    end
  end

  a_ctx_kill_frees :
  assert property (@(posedge clk) disable iff (!rst_n) kill_last |-> kill_cleared);

endmodule

bind dl_las_engine dl_ctx_checker u_dl_ctx_checker (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .buf_valid_reg(buf_valid_reg),
    .buf_killed(buf_killed),
    .insert(insert),
    .emit(emit),
    .wb_ctx(wb_ctx),
    .ctx_valid_reg(ctx_valid_reg),
    .ctx_jobs({
      ctx_job_reg[15],
      ctx_job_reg[14],
      ctx_job_reg[13],
      ctx_job_reg[12],
      ctx_job_reg[11],
      ctx_job_reg[10],
      ctx_job_reg[9],
      ctx_job_reg[8],
      ctx_job_reg[7],
      ctx_job_reg[6],
      ctx_job_reg[5],
      ctx_job_reg[4],
      ctx_job_reg[3],
      ctx_job_reg[2],
      ctx_job_reg[1],
      ctx_job_reg[0]
    }),
    .kill_valid(kill_valid),
    .kill_job(kill_job)
);
