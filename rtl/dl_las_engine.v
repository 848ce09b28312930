// LAS search engine: N_LANES lanes, a comparator tree and 16 RE contexts
//
// The contexts are served round robin, one pass per cycle, through a loop of
// LOOP_DEPTH stages (read z and d, lanes, tree, read g_s, update, write back),
// so every context makes one iteration every 16 cycles. An RE enters in the
// write-back slot of a free context, or of a context whose RE leaves in that
// same cycle, and leaves from write-back into a two-entry output queue. An RE
// whose allowance is not yet decided enters parked with a search limit, which
// the budget pool may raise, and searches up to it. It leaves early only when
// it converges, and otherwise makes no move until its allowance is broadcast.
// G, G_pp and the reciprocals of every block slot are kept in the engine.
`include "dl_defs.vh"

module dl_las_engine #(
    parameter N_LAYERS = 16,
    parameter N_LANES  = 2 * N_LAYERS,
    parameter SIDE_W   = 64,
    parameter ITER_W   = `DL_ITERS_W,
    parameter SEQ_W    = 5
) (
    input wire clk,
    input wire rst_n,

    // coefficient writes
    input wire cf_g_valid,
    input wire [`DL_SLOT_W-1:0] cf_g_slot,
    input wire [$clog2(N_LAYERS)-1:0] cf_g_col,
    input wire [N_LANES*`DL_GZ_W-1:0] cf_g_data,
    input wire cf_row_valid,
    input wire [`DL_SLOT_W-1:0] cf_row_slot,
    input wire [N_LAYERS*(`DL_GZ_W-1+`DL_RCP_W+`DL_RCP_E_W)-1:0] cf_row_data,

    // RE in
    input wire s_valid,
    output wire s_ready,
    output wire free_context,
    input wire [N_LANES*`DL_Z_W-1:0] s_z,
    input wire [N_LANES*`DL_D_W-1:0] s_d,
    input wire [`DL_JOB_W-1:0] s_job,
    input wire [`DL_SLOT_W-1:0] s_slot,
    input wire [`DL_QM_W*N_LAYERS-1:0] s_qm,
    input wire [N_LAYERS-1:0] s_search,
    input wire [ITER_W-1:0] s_allowance,
    input wire s_park,
    input wire [SEQ_W-1:0] s_seq,
    input wire [SIDE_W-1:0] s_side,

    // allowance or raised limit of a parked RE
    input wire rs_valid,
    input wire rs_final,
    input wire [`DL_JOB_W-1:0] rs_job,
    input wire [SEQ_W-1:0] rs_seq,
    input wire [ITER_W-1:0] rs_allowance,

    // parked RE leaving before its allowance is decided
    output wire leave_valid,
    output wire [`DL_JOB_W-1:0] leave_job,
    output wire [SEQ_W-1:0] leave_seq,
    output wire [ITER_W-1:0] leave_iters,

    // RE out
    output wire m_valid,
    input wire m_ready,
    output wire [N_LANES*`DL_Z_W-1:0] m_z,
    output wire [N_LANES*`DL_D_W-1:0] m_d,
    output wire [`DL_JOB_W-1:0] m_job,
    output wire [`DL_SLOT_W-1:0] m_slot,
    output wire [ITER_W-1:0] m_allowance,
    output wire [ITER_W-1:0] m_iters,
    output wire m_converged,
    output wire [SIDE_W-1:0] m_side,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job
);

  localparam N_CTX = 16;
  localparam CTX_W = $clog2(N_CTX);
  localparam QM_W = `DL_QM_W;
  localparam N_SLOTS = `DL_NBLOCK_SLOTS;
  localparam SLOT_W = `DL_SLOT_W;
  localparam JOB_W = `DL_JOB_W;
  localparam LANE_W = $clog2(N_LANES);
  localparam LAYER_W = LANE_W - 1;
  localparam GZ_W = `DL_GZ_W;
  localparam Z_W = `DL_Z_W;
  localparam D_W = `DL_D_W;
  localparam GPP_W = GZ_W - 1;
  localparam RCP_W = `DL_RCP_W;
  localparam RCP_E_W = `DL_RCP_E_W;
  localparam LAMBDA_W = `DL_LAMBDA_STEP_W;
  localparam F_W = `DL_F_W;
  localparam Z_BUS = N_LANES * Z_W;
  localparam D_BUS = N_LANES * D_W;
  localparam G_BUS = N_LANES * GZ_W;
  localparam STATE_W = Z_BUS + D_BUS;
  localparam COEF_W = GPP_W + RCP_W + RCP_E_W;
  localparam PROD_W = GZ_W + LAMBDA_W;

  // Loop stages: 0 read, 1..5 lane, one per tree level, then read g_s,
  // product, update and write back.
  localparam ST_TREE = 6 + LANE_W;
  localparam ST_UPDATE = ST_TREE + 2;
  localparam ST_WB = ST_TREE + 3;
  localparam LOOP_DEPTH = ST_WB + 1;

  // Round robin. keep stops synthesis from merging the counter with its
  // registered copy for the state A read address, which has the same input.
  (* keep *)
  reg [CTX_W-1:0] rr_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {CTX_W{1'b0}};
    end else begin
      rr_reg <= rr_reg + 1'b1;
    end
  end

  // Context status
  reg [N_CTX-1:0] ctx_valid_reg;
  reg [N_CTX-1:0] ctx_done_reg;
  reg [N_CTX-1:0] ctx_converged_reg;
  reg [N_CTX-1:0] ctx_parked_reg;
  reg [N_CTX-1:0] ctx_stall_reg;
  reg [SEQ_W-1:0] ctx_seq_reg[0:N_CTX-1];
  reg [ITER_W-1:0] ctx_iters_reg[0:N_CTX-1];
  reg [ITER_W-1:0] ctx_allowance_reg[0:N_CTX-1];
  reg [JOB_W-1:0] ctx_job_reg[0:N_CTX-1];
  reg [SLOT_W-1:0] ctx_slot_reg[0:N_CTX-1];
  reg [QM_W*N_LAYERS-1:0] ctx_qm_reg[0:N_CTX-1];
  reg [N_LAYERS-1:0] ctx_search_reg[0:N_CTX-1];

  // Pass control along the loop
  reg [LOOP_DEPTH-1:1] pipe_valid_reg;
  reg [LOOP_DEPTH-1:1] pipe_done_reg;
  reg [LOOP_DEPTH-1:1] pipe_stall_reg;
  reg [CTX_W*LOOP_DEPTH-1:CTX_W] pipe_ctx_reg;

  wire read_valid = ctx_valid_reg[rr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= {(LOOP_DEPTH - 1) {1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[LOOP_DEPTH-2:1], read_valid};
    end
  end

  // An RE enters at the context number of the write-back stage even when no
  // pass is there, so the context numbers start from reset as if the round
  // robin had always been running.
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_done_reg  <= {(LOOP_DEPTH - 1) {1'b0}};
      pipe_stall_reg <= {(LOOP_DEPTH - 1) {1'b0}};
      for (stage = 1; stage < LOOP_DEPTH; stage = stage + 1) begin
        pipe_ctx_reg[stage*CTX_W+:CTX_W] <= {CTX_W{1'b0}} - stage[CTX_W-1:0];
      end
    end else begin
      pipe_done_reg <= {
        pipe_done_reg[LOOP_DEPTH-2:1], ctx_done_reg[rr_reg] || ctx_stall_reg[rr_reg]
      };
      pipe_stall_reg <= {pipe_stall_reg[LOOP_DEPTH-2:1], ctx_stall_reg[rr_reg]};
      pipe_ctx_reg <= {pipe_ctx_reg[CTX_W*(LOOP_DEPTH-1)-1:CTX_W], rr_reg};
    end
  end

  wire [CTX_W-1:0] lane_in_ctx = pipe_ctx_reg[CTX_W+:CTX_W];
  wire [CTX_W-1:0] tree_ahead_ctx = pipe_ctx_reg[(ST_TREE-1)*CTX_W+:CTX_W];
  wire [CTX_W-1:0] tree_ctx = pipe_ctx_reg[ST_TREE*CTX_W+:CTX_W];
  wire [CTX_W-1:0] update_ctx = pipe_ctx_reg[ST_UPDATE*CTX_W+:CTX_W];
  wire [CTX_W-1:0] wb_ctx = pipe_ctx_reg[ST_WB*CTX_W+:CTX_W];

  // Storage
  wire [STATE_W-1:0] state_a_data;
  wire [STATE_W-1:0] state_b_data;
  wire [N_LAYERS*COEF_W-1:0] coef_data;
  wire [G_BUS-1:0] gcol_data;
  wire [SIDE_W-1:0] side_data;

  wire [STATE_W-1:0] state_wr_data;
  wire insert;

  // Tree outputs, input buffer and g_s read, declared ahead of the RAMs
  wire root_candidate;
  wire [F_W-1:0] root_cost;
  wire [LAMBDA_W-1:0] root_lambda;
  wire [LANE_W-1:0] tree_index;

  reg buf_valid_reg;
  reg [STATE_W-1:0] buf_state_reg;
  reg [JOB_W-1:0] buf_job_reg;
  reg [SLOT_W-1:0] buf_slot_reg;
  reg [QM_W*N_LAYERS-1:0] buf_qm_reg;
  reg [N_LAYERS-1:0] buf_search_reg;
  reg [ITER_W-1:0] buf_allowance_reg;
  reg buf_park_reg;
  reg [SEQ_W-1:0] buf_seq_reg;
  reg [SIDE_W-1:0] buf_side_reg;

  reg tree_move_reg;
  reg [LAMBDA_W-1:0] gcol_lambda_reg;
  reg [LAMBDA_W-1:0] gcol_lambda_negated_reg;
  reg [LANE_W-1:0] gcol_index_reg;

  // RAM address and enable copies
  //
  // The context number and the state write enable each reach the pins of
  // every state and side macro, so every RAM gets its own copies, registered
  // a cycle ahead from the stage before. keep stops synthesis from merging
  // them with the loop registers. The state write enable is widened to every
  // cycle in which a pass reaches write-back or an RE may be inserted. A
  // write in the extra cycles only lands in a context that is free or being
  // freed, because a context is refilled only through insert.
  reg [CTX_W-1:0] state_a_rd_ctx_reg;
  reg [CTX_W-1:0] state_a_wr_ctx_reg;
  reg [CTX_W-1:0] state_b_rd_ctx_reg;
  reg [CTX_W-1:0] state_b_wr_ctx_reg;
  reg [CTX_W-1:0] side_wr_ctx_reg;
  reg state_a_wr_en_reg;
  reg state_b_wr_en_reg;
  wire state_wr_ahead = pipe_valid_reg[ST_UPDATE] || buf_valid_reg || s_valid;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      state_a_rd_ctx_reg <= {CTX_W{1'b0}};
      state_a_wr_en_reg  <= 1'b0;
      state_b_wr_en_reg  <= 1'b0;
    end else begin
      state_a_rd_ctx_reg <= rr_reg + 1'b1;
      state_a_wr_en_reg  <= state_wr_ahead;
      state_b_wr_en_reg  <= state_wr_ahead;
    end
  end

  (* keep *)
  always @(posedge clk) begin
    state_a_wr_ctx_reg <= update_ctx;
    state_b_wr_ctx_reg <= update_ctx;
    side_wr_ctx_reg <= update_ctx;
    state_b_rd_ctx_reg <= tree_ahead_ctx;
  end

  dl_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(N_CTX)
  ) u_state_a (
      .clk(clk),
      .wr_en(state_a_wr_en_reg),
      .wr_addr(state_a_wr_ctx_reg),
      .wr_data(state_wr_data),
      .rd_en(read_valid),
      .rd_addr(state_a_rd_ctx_reg),
      .rd_data(state_a_data)
  );

  // A second copy of z and d is read again after the tree, so z does not
  // travel the loop in registers.
  dl_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(N_CTX)
  ) u_state_b (
      .clk(clk),
      .wr_en(state_b_wr_en_reg),
      .wr_addr(state_b_wr_ctx_reg),
      .wr_data(state_wr_data),
      .rd_en(1'b1),
      .rd_addr(state_b_rd_ctx_reg),
      .rd_data(state_b_data)
  );

  dl_ram_1r1w #(
      .WIDTH(N_LAYERS * COEF_W),
      .DEPTH(N_SLOTS)
  ) u_coef (
      .clk(clk),
      .wr_en(cf_row_valid),
      .wr_addr(cf_row_slot),
      .wr_data(cf_row_data),
      .rd_en(read_valid),
      .rd_addr(ctx_slot_reg[rr_reg]),
      .rd_data(coef_data)
  );

  // G is stored by layer only. Column N+l of the real G is column l with its
  // halves swapped and the new upper half negated.
  dl_ram_1r1w #(
      .WIDTH(G_BUS),
      .DEPTH(N_SLOTS * N_LAYERS)
  ) u_gram (
      .clk(clk),
      .wr_en(cf_g_valid),
      .wr_addr({cf_g_slot, cf_g_col}),
      .wr_data(cf_g_data),
      .rd_en(1'b1),
      .rd_addr({ctx_slot_reg[tree_ctx], tree_index[LAYER_W-1:0]}),
      .rd_data(gcol_data)
  );

  dl_ram_1r1w #(
      .WIDTH(SIDE_W),
      .DEPTH(N_CTX)
  ) u_side (
      .clk(clk),
      .wr_en(insert),
      .wr_addr(side_wr_ctx_reg),
      .wr_data(buf_side_reg),
      .rd_en(1'b1),
      .rd_addr(update_ctx),
      .rd_data(side_data)
  );

  // Lanes
  reg [QM_W*N_LAYERS-1:0] lane_qm;
  reg [N_LAYERS-1:0] lane_search;

  always @(*) begin
    lane_qm = ctx_qm_reg[lane_in_ctx];
    lane_search = ctx_search_reg[lane_in_ctx];
  end

  wire [N_LANES-1:0] leaf_candidate;
  wire [N_LANES*F_W-1:0] leaf_cost;
  wire [N_LANES*LAMBDA_W-1:0] leaf_lambda;

  genvar p;
  generate
    for (p = 0; p < N_LANES; p = p + 1) begin : g_lane
      localparam LAYER = p % N_LAYERS;
      localparam COEF_LSB = LAYER * COEF_W;

      dl_las_lane #(
          .Z_W(Z_W),
          .D_W(D_W),
          .GPP_W(GPP_W),
          .RCP_W(RCP_W),
          .RCP_E_W(RCP_E_W),
          .LAMBDA_W(LAMBDA_W),
          .F_W(F_W)
      ) u_lane (
          .clk(clk),
          .z(state_a_data[p*Z_W+:Z_W]),
          .d(state_a_data[Z_BUS+p*D_W+:D_W]),
          .gpp(coef_data[COEF_LSB+:GPP_W]),
          .rcp_m(coef_data[COEF_LSB+GPP_W+:RCP_W]),
          .rcp_e(coef_data[COEF_LSB+GPP_W+RCP_W+:RCP_E_W]),
          .qm(lane_qm[QM_W*LAYER+:QM_W]),
          .enable(lane_search[LAYER]),
          .candidate(leaf_candidate[p]),
          .cost(leaf_cost[p*F_W+:F_W]),
          .lambda(leaf_lambda[p*LAMBDA_W+:LAMBDA_W])
      );
    end
  endgenerate

  // Tree
  dl_las_tree #(
      .N_LANES(N_LANES),
      .F_W(F_W),
      .LAMBDA_W(LAMBDA_W),
      .INDEX_W(LANE_W)
  ) u_tree (
      .clk(clk),
      .leaf_candidate(leaf_candidate),
      .leaf_cost(leaf_cost),
      .leaf_lambda(leaf_lambda),
      .root_candidate(root_candidate),
      .root_cost(root_cost),
      .root_lambda(root_lambda),
      .root_index(tree_index)
  );

  // A move only when the best cost change is negative
  wire tree_move = pipe_valid_reg[ST_TREE] && !pipe_done_reg[ST_TREE] && root_candidate &&
      root_cost[F_W-1];

  always @(posedge clk) begin
    tree_move_reg <= tree_move;
    gcol_lambda_reg <= root_lambda;
    gcol_lambda_negated_reg <= -root_lambda;
    gcol_index_reg <= tree_index;
  end

  // lambda_s * g_s
  reg [N_LANES*PROD_W-1:0] update_prod_reg;
  reg [STATE_W-1:0] update_state_reg;
  reg update_move_reg;
  // Five bits of lambda are enough for d, because d + lambda stays in the grid.
  reg [D_W-1:0] update_step_reg;
  reg [LANE_W-1:0] update_index_reg;

  wire gcol_imag = gcol_index_reg[LANE_W-1];

  generate
    for (p = 0; p < N_LANES; p = p + 1) begin : g_prod
      localparam SWAP = (p + N_LAYERS) % N_LANES;

      wire signed [GZ_W-1:0] g_direct = gcol_data[p*GZ_W+:GZ_W];
      wire signed [GZ_W-1:0] g_swapped = gcol_data[SWAP*GZ_W+:GZ_W];
      wire signed [LAMBDA_W-1:0] factor = !gcol_imag ? gcol_lambda_reg
          : (p < N_LAYERS) ? gcol_lambda_negated_reg : gcol_lambda_reg;
      wire signed [GZ_W-1:0] g_entry = gcol_imag ? g_swapped : g_direct;

      always @(posedge clk) begin
        update_prod_reg[p*PROD_W+:PROD_W] <= factor * g_entry;
      end
    end
  endgenerate

  always @(posedge clk) begin
    update_state_reg <= state_b_data;
    update_move_reg  <= tree_move_reg;
    update_step_reg  <= gcol_lambda_reg[D_W-1:0];
    update_index_reg <= gcol_index_reg;
  end

  // z -= lambda_s * g_s, d_s += lambda_s
  reg [Z_BUS-1:0] wb_z_reg;
  reg [D_BUS-1:0] wb_d_reg;
  reg wb_move_reg;

  generate
    for (p = 0; p < N_LANES; p = p + 1) begin : g_update
      wire signed [Z_W-1:0] z_old = update_state_reg[p*Z_W+:Z_W];
      wire signed [PROD_W-1:0] prod = update_prod_reg[p*PROD_W+:PROD_W];
      wire signed [Z_W-1:0] z_moved = z_old - {{(Z_W - PROD_W) {prod[PROD_W-1]}}, prod};
      wire signed [D_W-1:0] d_old = update_state_reg[Z_BUS+p*D_W+:D_W];
      wire hit = update_move_reg && (update_index_reg == p);

      always @(posedge clk) begin
        wb_z_reg[p*Z_W+:Z_W] <= update_move_reg ? z_moved : z_old;
        wb_d_reg[p*D_W+:D_W] <= hit ? d_old + update_step_reg : d_old;
      end
    end
  endgenerate

  always @(posedge clk) begin
    wb_move_reg <= update_move_reg;
  end

  // Input buffer. An engine whose contexts are all parked takes no RE, so an
  // RE with an allowance never waits in the buffer behind parked REs.
  wire buf_killed = kill_valid && (kill_job == buf_job_reg);
  wire accept = s_valid && s_ready;
  wire all_parked = &(ctx_valid_reg & ctx_parked_reg);

  assign s_ready = !buf_valid_reg && !all_parked;

  // Allowance broadcast. A raise only lifts the search limit of a parked RE,
  // and a final broadcast also ends its parking.
  wire buf_resolved = rs_valid && buf_valid_reg && buf_park_reg && (buf_job_reg == rs_job) &&
      (buf_seq_reg == rs_seq);
  wire buf_park = buf_park_reg && !(buf_resolved && rs_final);
  wire [ITER_W-1:0] buf_allowance = buf_resolved ? rs_allowance : buf_allowance_reg;

  reg [N_CTX-1:0] ctx_resolved;
  integer ctx;

  always @(*) begin
    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      ctx_resolved[ctx] = rs_valid && ctx_valid_reg[ctx] && ctx_parked_reg[ctx] &&
          (ctx_job_reg[ctx] == rs_job) && (ctx_seq_reg[ctx] == rs_seq);
    end
  end

  // Write back. A stalled pass changes nothing. A parked RE leaves only when
  // it converges, and reaching its limit stalls it instead.
  wire out_space;

  wire wb_valid = pipe_valid_reg[ST_WB] && !pipe_stall_reg[ST_WB];
  wire wb_done = pipe_done_reg[ST_WB];
  wire wb_killed = kill_valid && (kill_job == ctx_job_reg[wb_ctx]);
  wire wb_live = wb_valid && ctx_valid_reg[wb_ctx] && !wb_killed;
  wire wb_parked = ctx_parked_reg[wb_ctx];
  wire wb_decided = wb_parked && ctx_resolved[wb_ctx] && rs_final;
  wire [ITER_W-1:0] iters_next = ctx_iters_reg[wb_ctx] + 1'b1;
  wire wb_exit = wb_done || !wb_move_reg ||
      (!wb_parked && (iters_next >= ctx_allowance_reg[wb_ctx]));
  wire [ITER_W-1:0] wb_iters = wb_done ? ctx_iters_reg[wb_ctx] : iters_next;
  wire wb_converged = wb_done ? ctx_converged_reg[wb_ctx] : !wb_move_reg;
  wire emit = wb_live && wb_exit && out_space;
  wire hold = wb_live && !emit;

  // An RE that leaves parked carries allowance 0, so no credit is returned
  // for it, unless its allowance arrives in the same cycle.
  wire [ITER_W-1:0] emit_allowance = !wb_parked ? ctx_allowance_reg[wb_ctx]
      : wb_decided ? rs_allowance : {ITER_W{1'b0}};

  assign leave_valid = emit && wb_parked && !wb_decided;
  assign leave_job = ctx_job_reg[wb_ctx];
  assign leave_seq = ctx_seq_reg[wb_ctx];
  assign leave_iters = wb_iters;

  assign insert = buf_valid_reg && !buf_killed && (!ctx_valid_reg[wb_ctx] || emit);
  assign state_wr_data = insert ? buf_state_reg : {wb_d_reg, wb_z_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_valid_reg <= 1'b0;
      buf_park_reg  <= 1'b0;
    end else if (accept) begin
      buf_valid_reg <= 1'b1;
      buf_park_reg  <= s_park;
    end else if (insert || buf_killed) begin
      buf_valid_reg <= 1'b0;
      buf_park_reg  <= 1'b0;
    end else if (buf_resolved && rs_final) begin
      buf_park_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      buf_state_reg <= {s_d, s_z};
      buf_job_reg <= s_job;
      buf_slot_reg <= s_slot;
      buf_qm_reg <= s_qm;
      buf_search_reg <= s_search;
      buf_allowance_reg <= s_allowance;
      buf_seq_reg <= s_seq;
      buf_side_reg <= s_side;
    end else if (buf_resolved) begin
      buf_allowance_reg <= rs_allowance;
    end
  end

  // Context status. A context that reaches its allowance without leaving is
  // marked done, and a parked one that reaches its limit is stalled. An RE
  // given 0 leaves at its next pass with no iteration.
  reg [N_CTX-1:0] ctx_hold;
  reg [N_CTX-1:0] status_done;
  reg [ITER_W-1:0] status_iters[0:N_CTX-1];
  reg [ITER_W-1:0] status_allowance[0:N_CTX-1];

  always @(*) begin
    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      ctx_hold[ctx] = hold && (wb_ctx == ctx[CTX_W-1:0]);
      status_iters[ctx] = ctx_hold[ctx] ? wb_iters : ctx_iters_reg[ctx];
      status_allowance[ctx] = ctx_resolved[ctx] ? rs_allowance : ctx_allowance_reg[ctx];
      status_done[ctx] = (ctx_hold[ctx] ? wb_exit : ctx_done_reg[ctx]) ||
          (ctx_resolved[ctx] && rs_final && (status_iters[ctx] >= status_allowance[ctx]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg  <= {N_CTX{1'b0}};
      ctx_done_reg   <= {N_CTX{1'b0}};
      ctx_parked_reg <= {N_CTX{1'b0}};
      ctx_stall_reg  <= {N_CTX{1'b0}};
    end else begin
      for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
        if (insert && (wb_ctx == ctx[CTX_W-1:0])) begin
          ctx_valid_reg[ctx]  <= 1'b1;
          ctx_done_reg[ctx]   <= !buf_park && (buf_allowance == {ITER_W{1'b0}});
          ctx_parked_reg[ctx] <= buf_park;
          ctx_stall_reg[ctx]  <= buf_park && (buf_allowance == {ITER_W{1'b0}});
        end else if (emit && (wb_ctx == ctx[CTX_W-1:0])) begin
          ctx_valid_reg[ctx] <= 1'b0;
        end else if (ctx_hold[ctx] || ctx_resolved[ctx]) begin
          ctx_done_reg[ctx] <= status_done[ctx];
          ctx_parked_reg[ctx] <= ctx_parked_reg[ctx] && !(ctx_resolved[ctx] && rs_final);
          ctx_stall_reg[ctx] <= ctx_parked_reg[ctx] && !(ctx_resolved[ctx] && rs_final) &&
              !status_done[ctx] && (status_iters[ctx] >= status_allowance[ctx]);
        end

        // A kill frees the job's contexts at once. The context taking a new
        // RE in this cycle still holds the job of its last RE, so it is
        // skipped.
        if (kill_valid && (ctx_job_reg[ctx] == kill_job) &&
            !(insert && (wb_ctx == ctx[CTX_W-1:0]))) begin
          ctx_valid_reg[ctx] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (ctx = 0; ctx < N_CTX; ctx = ctx + 1) begin
      if (ctx_resolved[ctx]) begin
        ctx_allowance_reg[ctx] <= rs_allowance;
      end
    end

    if (insert) begin
      ctx_iters_reg[wb_ctx] <= {ITER_W{1'b0}};
      ctx_converged_reg[wb_ctx] <= 1'b0;
      ctx_allowance_reg[wb_ctx] <= buf_allowance;
      ctx_seq_reg[wb_ctx] <= buf_seq_reg;
      ctx_job_reg[wb_ctx] <= buf_job_reg;
      ctx_slot_reg[wb_ctx] <= buf_slot_reg;
      ctx_qm_reg[wb_ctx] <= buf_qm_reg;
      ctx_search_reg[wb_ctx] <= buf_search_reg;
    end else if (hold) begin
      ctx_iters_reg[wb_ctx] <= wb_iters;
      ctx_converged_reg[wb_ctx] <= wb_converged;
    end
  end

  assign free_context = ~&ctx_valid_reg;

  // Output queue
  localparam OUT_W = STATE_W + SIDE_W + JOB_W + SLOT_W + 2 * ITER_W + 1;

  dl_las_queue #(
      .WIDTH  (OUT_W),
      .JOB_LSB(SLOT_W + 2 * ITER_W + 1)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(emit),
      .s_ready(out_space),
      .s_data({
        wb_d_reg,
        wb_z_reg,
        side_data,
        ctx_job_reg[wb_ctx],
        ctx_slot_reg[wb_ctx],
        emit_allowance,
        wb_iters,
        wb_converged
      }),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data({m_d, m_z, m_side, m_job, m_slot, m_allowance, m_iters, m_converged}),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );

endmodule
