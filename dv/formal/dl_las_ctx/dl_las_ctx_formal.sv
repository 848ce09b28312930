// Formal wrapper of dl_las_engine: an RE keeps its context until it leaves or is killed
`include "dl_defs.vh"

module dl_las_ctx_formal #(
    parameter int N_LAYERS = 2,
    parameter int N_LANES = 2 * N_LAYERS,
    parameter int SIDE_W = 2,
    parameter int ITER_W = `DL_ITERS_W,
    parameter int SEQ_W = 3
) (
    input logic clk,
    input logic track,
    input logic [SIDE_W-1:0] tag,
    input logic s_valid,
    input logic [`DL_JOB_W-1:0] s_job,
    input logic [`DL_SLOT_W-1:0] s_slot,
    input logic [`DL_QM_W*N_LAYERS-1:0] s_qm,
    input logic [N_LAYERS-1:0] s_search,
    input logic [ITER_W-1:0] s_allowance,
    input logic s_park,
    input logic [SEQ_W-1:0] s_seq,
    input logic [SIDE_W-1:0] s_side,
    input logic rs_valid,
    input logic rs_final,
    input logic [`DL_JOB_W-1:0] rs_job,
    input logic [SEQ_W-1:0] rs_seq,
    input logic [ITER_W-1:0] rs_allowance,
    input logic m_ready,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job
);

  localparam int N_CTX = 16;

  logic rst_n;
  logic s_ready;
  logic free_context;
  logic m_valid;
  logic [N_LANES*`DL_Z_W-1:0] m_z;
  logic [N_LANES*`DL_D_W-1:0] m_d;
  logic [`DL_JOB_W-1:0] m_job;
  logic [`DL_SLOT_W-1:0] m_slot;
  logic [ITER_W-1:0] m_allowance;
  logic [ITER_W-1:0] m_iters;
  logic m_converged;
  logic [SIDE_W-1:0] m_side;
  logic leave_valid;
  logic [`DL_JOB_W-1:0] leave_job;
  logic [SEQ_W-1:0] leave_seq;
  logic [ITER_W-1:0] leave_iters;

  // The coefficients and the search state play no part here, and the
  // comparator tree is cut in the script, so every pass may or may not move
  dl_las_engine #(
      .N_LAYERS(N_LAYERS),
      .N_LANES(N_LANES),
      .SIDE_W(SIDE_W),
      .ITER_W(ITER_W),
      .SEQ_W(SEQ_W)
  ) u_engine (
      .clk(clk),
      .rst_n(rst_n),
      .cf_g_valid(1'b0),
      .cf_g_slot('0),
      .cf_g_col('0),
      .cf_g_data('0),
      .cf_row_valid(1'b0),
      .cf_row_slot('0),
      .cf_row_data('0),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .free_context(free_context),
      .s_z('0),
      .s_d('0),
      .s_job(s_job),
      .s_slot(s_slot),
      .s_qm(s_qm),
      .s_search(s_search),
      .s_allowance(s_allowance),
      .s_park(s_park),
      .s_seq(s_seq),
      .s_side(s_side),
      .rs_valid(rs_valid),
      .rs_final(rs_final),
      .rs_job(rs_job),
      .rs_seq(rs_seq),
      .rs_allowance(rs_allowance),
      .leave_valid(leave_valid),
      .leave_job(leave_job),
      .leave_seq(leave_seq),
      .leave_iters(leave_iters),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_z(m_z),
      .m_d(m_d),
      .m_job(m_job),
      .m_slot(m_slot),
      .m_allowance(m_allowance),
      .m_iters(m_iters),
      .m_converged(m_converged),
      .m_side(m_side),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  assign rst_n = !first_reg;

  // Cycles since reset, for the helpers on registered RAM reads
  logic [4:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) age <= '0;
    else if (age != 5'(N_CTX)) age <= age + 5'd1;
  end

  // Tag of the tracked RE, fixed for the run and carried by no other RE
  logic [SIDE_W-1:0] tag_reg;

  always_ff @(posedge clk) tag_reg <= tag;

  // Where the tracked RE is: not yet taken, in the input buffer, in a
  // context, in the output queue, or gone (left or killed)
  typedef enum logic [2:0] {
    T_NONE,
    T_BUF,
    T_CTX,
    T_OUT,
    T_GONE
  } where_t;

  where_t where;
  logic [3:0] track_ctx;
  logic [`DL_JOB_W-1:0] track_job;
  logic [`DL_SLOT_W-1:0] track_slot;
  logic [ITER_W-1:0] track_allowance;
  logic track_parked;
  logic [SEQ_W-1:0] track_seq;

  wire accept = s_valid && s_ready;
  wire take_tracked = accept && track && where == T_NONE;
  wire insert = u_engine.insert;
  wire emit = u_engine.emit;
  wire [3:0] wb_ctx = u_engine.wb_ctx;
  wire killed = kill_valid && kill_job == track_job;
  wire leave = m_valid && m_ready && m_side == tag;
  wire resolved = rs_valid && rs_job == track_job && rs_seq == track_seq && track_parked &&
      (where == T_BUF || where == T_CTX);

  // A parked RE takes a raised limit or its allowance from the pool's
  // broadcast, and stays parked if it leaves before its allowance
  wire decided = resolved && rs_final;

  always_ff @(posedge clk) begin
    if (take_tracked) begin
      track_parked <= s_park;
      track_seq <= s_seq;
    end else if (decided) begin
      track_parked <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      where <= T_NONE;
    end else begin
      case (where)
        T_NONE: begin
          if (take_tracked) begin
            where <= T_BUF;
            track_job <= s_job;
            track_slot <= s_slot;
            track_allowance <= s_allowance;
          end
        end
        T_BUF: begin
          if (resolved) track_allowance <= rs_allowance;
          if (killed) where <= T_GONE;
          else if (insert) begin
            where <= T_CTX;
            track_ctx <= wb_ctx;
          end
        end
        T_CTX: begin
          if (resolved) track_allowance <= rs_allowance;
          if (emit && wb_ctx == track_ctx) where <= T_OUT;
          else if (killed) where <= T_GONE;
        end
        T_OUT: begin
          if (killed || leave) where <= T_GONE;
        end
        default: where <= T_GONE;
      endcase
    end
  end

  // The pool numbers the parked REs of a job apart, so no parked RE enters
  // with the job and number of one still parked in the engine
  logic seq_taken;

  always_comb begin
    seq_taken = u_engine.buf_valid_reg && u_engine.buf_park_reg && u_engine.buf_job_reg == s_job &&
        u_engine.buf_seq_reg == s_seq;
    for (int c = 0; c < N_CTX; c++) begin
      if (u_engine.ctx_valid_reg[c] && u_engine.ctx_parked_reg[c] && u_engine.ctx_job_reg[c] == s_job &&
          u_engine.ctx_seq_reg[c] == s_seq) begin
        seq_taken = 1'b1;
      end
    end
  end

  // A broadcast never lowers the limit of the parked RE it names, because
  // the pool raises a limit only to more slack and decides at least the limit
  logic lowered;

  always_comb begin
    lowered = u_engine.buf_resolved && rs_allowance < u_engine.buf_allowance_reg;
    for (int c = 0; c < N_CTX; c++) begin
      if (u_engine.ctx_resolved[c] && rs_allowance < u_engine.ctx_allowance_reg[c]) lowered = 1'b1;
    end
  end

  always_comb begin
    if (!first_reg) begin
      assume (tag == tag_reg);
      assume (!accept || (s_side == tag) == take_tracked);
      assume (!accept || !s_park || !seq_taken);
      assume (!lowered);
    end
  end

  // Context state of the tracked RE's context
  logic track_valid;
  logic [`DL_JOB_W-1:0] ctx_job;
  logic [`DL_SLOT_W-1:0] ctx_slot;
  logic [ITER_W-1:0] ctx_allowance;
  logic [SIDE_W-1:0] ctx_side;

  always_comb begin
    track_valid = u_engine.ctx_valid_reg[track_ctx];
    ctx_job = u_engine.ctx_job_reg[track_ctx];
    ctx_slot = u_engine.ctx_slot_reg[track_ctx];
    ctx_allowance = u_engine.ctx_allowance_reg[track_ctx];
    ctx_side = u_engine.u_side.mem[track_ctx];
  end

  // The input buffer keeps the RE until it takes a context
  a_buf_held :
  assert property (@(posedge clk) first_reg || where != T_BUF ||
      (u_engine.buf_valid_reg && u_engine.buf_job_reg == track_job && !accept));

  // A context holding the RE is neither released nor given another RE
  // until the RE leaves it, unless its job is killed
  a_ctx_held :
  assert property (@(posedge clk) first_reg || where != T_CTX ||
      (track_valid && ctx_job == track_job && ctx_slot == track_slot &&
       ctx_allowance == track_allowance));
  a_ctx_not_taken :
  assert property (@(posedge clk) first_reg || where != T_CTX || !insert || wb_ctx != track_ctx ||
      emit);

  // The RE leaves once, with its own job, slot and tag, never after its
  // kill, and within its allowance. One that leaves parked has converged
  // within its limit, carries allowance 0 and is reported to the pool as it
  // leaves its context.
  wire [ITER_W-1:0] out_allowance = track_parked ? '0 : track_allowance;
  wire track_emit = where == T_CTX && emit && wb_ctx == track_ctx;

  a_leave :
  assert property (@(posedge clk) first_reg || !(m_valid && m_side == tag) ||
      (where == T_OUT && m_job == track_job && m_slot == track_slot &&
       m_allowance == out_allowance && m_iters <= track_allowance &&
       (!track_parked || (m_converged && m_iters != 0))));
  a_leave_event :
  assert property (@(posedge clk) first_reg || !track_emit ||
      (leave_valid == (track_parked && !decided) &&
       (!leave_valid || (leave_job == track_job && leave_seq == track_seq && leave_iters != 0 &&
                         leave_iters <= track_allowance))));

  // Once out, the RE is at most one place behind the head of the queue, so
  // at most one other RE leaves ahead of it, and it never leaves with
  // another tag
  logic [1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || where != T_OUT) ahead <= '0;
    else if (m_valid && m_ready && m_side != tag && ahead != 2'd3) ahead <= ahead + 2'd1;
  end

  a_leave_next :
  assert property (@(posedge clk) first_reg || ahead <= 2'd1);

  // Helper invariants for the induction: no other RE in the buffer, a
  // context or the output queue carries the tag, the tracked RE's count
  // stays below its allowance, and the queue holds it only while it is out
  localparam int ENTRY_SIDE = `DL_JOB_W + `DL_SLOT_W + 2 * ITER_W + 1;

  logic [N_CTX-1:0] side_is_tag;
  logic [1:0] entry_tag;
  logic [1:0] entry_owner;
  logic [1:0] entry_present;
  logic [ITER_W-1:0] ctx_iters;
  logic [SEQ_W-1:0] ctx_seq;

  always_comb begin
    for (int c = 0; c < N_CTX; c++) side_is_tag[c] = u_engine.u_side.mem[c] == tag;
    for (int k = 0; k < 2; k++) begin
      entry_tag[k] = u_engine.u_out.entry_reg[k][ENTRY_SIDE+:SIDE_W] == tag;
      entry_owner[k] = u_engine.u_out.entry_reg[k][2*ITER_W+1+:`DL_SLOT_W] == track_slot &&
          u_engine.u_out.entry_reg[k][`DL_SLOT_W+2*ITER_W+1+:`DL_JOB_W] == track_job &&
          u_engine.u_out.entry_reg[k][ITER_W+1+:ITER_W] == out_allowance &&
          u_engine.u_out.entry_reg[k][1+:ITER_W] <= track_allowance &&
          (!track_parked || (u_engine.u_out.entry_reg[k][0] &&
                             u_engine.u_out.entry_reg[k][1+:ITER_W] != 0));
      entry_present[k] = u_engine.u_out.count_reg == 2'd2 ||
          (u_engine.u_out.count_reg == 2'd1 && u_engine.u_out.rd_reg == 1'(k));
    end
    ctx_iters = u_engine.ctx_iters_reg[track_ctx];
    ctx_seq = u_engine.ctx_seq_reg[track_ctx];
  end

  h_queue_count :
  assert property (@(posedge clk) first_reg || (u_engine.u_out.count_reg <= 2'd2 &&
      u_engine.u_out.wr_reg == (u_engine.u_out.rd_reg ^ u_engine.u_out.count_reg[0])));

  // Loop depth of the engine: read, five lane stages, the tree levels, g_s,
  // product, update and write-back
  localparam int LOOP_DEPTH = 10 + $clog2(N_LANES);

  logic [LOOP_DEPTH-1:1] pipe_in_step;
  logic side_read_right;

  always_comb begin
    for (int stage = 1; stage < LOOP_DEPTH; stage++) begin
      pipe_in_step[stage] = u_engine.pipe_ctx_reg[stage*4+:4] == u_engine.rr_reg - 4'(stage) &&
          (u_engine.pipe_stall_reg[stage] ||
           (u_engine.pipe_done_reg[stage] == u_engine.ctx_done_reg[u_engine.pipe_ctx_reg[stage*4+:4]] &&
            !u_engine.ctx_stall_reg[u_engine.pipe_ctx_reg[stage*4+:4]]));
    end
    side_read_right = u_engine.u_side.rd_data == u_engine.u_side.mem[wb_ctx];
  end

  for (genvar stage = 1; stage < LOOP_DEPTH; stage++) begin : g_stage
    h_loop :
    assert property (@(posedge clk) first_reg || pipe_in_step[stage]);
  end

  h_side :
  assert property (@(posedge clk) first_reg || age <= 5'(LOOP_DEPTH) ||
      (u_engine.side_wr_ctx_reg == wb_ctx && side_read_right));

  h_out_held :
  assert property (@(posedge clk) first_reg || where != T_OUT ||
      (entry_present & u_engine.u_out.live_reg & entry_tag & entry_owner) != 2'b00);

  wire head = u_engine.u_out.rd_reg;

  h_ahead :
  assert property (@(posedge clk) first_reg || where != T_OUT || ahead == 2'd0 ||
      (entry_present[head] && u_engine.u_out.live_reg[head] && entry_tag[head] && entry_owner[head]));

  h_one_entry :
  assert property (@(posedge clk) first_reg ||
      (entry_present & u_engine.u_out.live_reg & entry_tag) != 2'b11);

  wire ctx_done = u_engine.ctx_done_reg[track_ctx];
  wire ctx_stall = u_engine.ctx_stall_reg[track_ctx];

  h_ctx_side :
  assert property (@(posedge clk) first_reg || where != T_CTX ||
      (side_is_tag[track_ctx] && u_engine.ctx_parked_reg[track_ctx] == track_parked &&
       ctx_iters <= track_allowance &&
       (track_parked ? (ctx_seq == track_seq &&
                        ctx_stall == (ctx_iters == track_allowance && !ctx_done) &&
                        (!ctx_done || (u_engine.ctx_converged_reg[track_ctx] && ctx_iters != 0))) :
        ((ctx_iters < track_allowance || ctx_done) && !ctx_stall))));
  h_buf_side :
  assert property (@(posedge clk) first_reg || !u_engine.buf_valid_reg || where == T_BUF ||
      u_engine.buf_side_reg != tag);
  h_buf_owner :
  assert property (@(posedge clk) first_reg || where != T_BUF ||
      (u_engine.buf_side_reg == tag && u_engine.buf_slot_reg == track_slot &&
       u_engine.buf_park_reg == track_parked && u_engine.buf_allowance_reg == track_allowance &&
       (!track_parked || u_engine.buf_seq_reg == track_seq)));

  for (genvar c = 0; c < N_CTX; c++) begin : g_ctx
    logic [ITER_W-1:0] iters;
    logic [ITER_W-1:0] allowance;

    always_comb begin
      iters = u_engine.ctx_iters_reg[c];
      allowance = u_engine.ctx_allowance_reg[c];
    end

    h_parked_limit :
    assert property (@(posedge clk) first_reg || !u_engine.ctx_valid_reg[c] ||
        !u_engine.ctx_parked_reg[c] || (iters <= allowance &&
         u_engine.ctx_stall_reg[c] == (iters == allowance && !u_engine.ctx_done_reg[c])));
    h_decided_flags :
    assert property (@(posedge clk) first_reg || !u_engine.ctx_valid_reg[c] ||
        u_engine.ctx_parked_reg[c] || !u_engine.ctx_stall_reg[c]);

    h_other_side :
    assert property (@(posedge clk) first_reg || !u_engine.ctx_valid_reg[c] ||
        (where == T_CTX && track_ctx == 4'(c)) || !side_is_tag[c]);
  end

  for (genvar k = 0; k < 2; k++) begin : g_entry
    h_entry :
    assert property (@(posedge clk) first_reg || !entry_present[k] || !u_engine.u_out.live_reg[k] ||
        !entry_tag[k] || (where == T_OUT && entry_owner[k]));
  end

endmodule
