// Likelihood ascent search: RE dispatch, search engines and result merge
//
// REs from dl_mf are handed out in arrival order to any engine that can take
// them, preferring one with a free context, with the allowance from their
// job's budget pool, or parked in a context when the allowance is not yet
// certain. A parked RE searches up to the part of its allowance that is
// already certain. mmse REs and REs without an allowance skip the engines.
// Results leave in any order, and we count the REs of each block slot inside
// the unit so the last RE of a block to leave carries last_of_block, which
// dl_soft turns into the slot release.
`include "dl_defs.vh"

module dl_las #(
    parameter N_LAYERS  = 16,
    parameter N_LANES   = 2 * N_LAYERS,
    parameter N_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    // coefficient broadcast from dl_chan
    input wire lcf_valid,
    input wire [`DL_SLOT_W-1:0] lcf_slot,
    input wire [`DL_COORD_W-1:0] lcf_col,
    input wire [N_LANES*`DL_GZ_W-1:0] lcf_gcol,
    input wire [`DL_RCP_W-1:0] lcf_rcp_m,
    input wire [`DL_RCP_E_W-1:0] lcf_rcp_e,

    // REs from dl_mf
    input wire mre_valid,
    output wire mre_ready,
    input wire [`DL_JOB_W-1:0] mre_job,
    input wire [`DL_SLOT_W-1:0] mre_slot,
    input wire [`DL_TAG_W-1:0] mre_tag,
    input wire [`DL_RE_W-1:0] mre_re,
    input wire mre_mode,
    input wire [`DL_LAYER_MASK_W-1:0] mre_tp,
    input wire [`DL_QM_VEC_W-1:0] mre_qm,
    input wire [`DL_LAYERS_W-1:0] mre_layers,
    input wire [`DL_CAP_W-1:0] mre_cap,
    input wire mre_last_of_block,
    input wire mre_last_of_tile,
    input wire [N_LANES*`DL_Z_W-1:0] mre_z,
    input wire [N_LANES*`DL_D_W-1:0] mre_d,
    input wire [N_LANES*`DL_X_W-1:0] mre_x,

    // REs to dl_soft
    output wire lre_valid,
    input wire lre_ready,
    output wire [`DL_JOB_W-1:0] lre_job,
    output wire [`DL_SLOT_W-1:0] lre_slot,
    output wire [`DL_TAG_W-1:0] lre_tag,
    output wire [`DL_RE_W-1:0] lre_re,
    output wire lre_mode,
    output wire [`DL_LAYER_MASK_W-1:0] lre_tp,
    output wire [`DL_QM_VEC_W-1:0] lre_qm,
    output wire [`DL_LAYERS_W-1:0] lre_layers,
    output wire [`DL_CAP_W-1:0] lre_cap,
    output wire lre_last_of_block,
    output wire lre_last_of_tile,
    output wire [N_LANES*`DL_Z_W-1:0] lre_z,
    output wire [N_LANES*`DL_D_W-1:0] lre_d,
    output wire [N_LANES*`DL_X_W-1:0] lre_x,
    output wire lre_searched,
    output wire lre_degraded,
    output wire [`DL_ITERS_W-1:0] lre_iters,

    // budget of each job, at its first channel block
    input wire budget_valid,
    input wire [`DL_JOB_W-1:0] budget_job,
    input wire [`DL_BUDGET_W-1:0] budget_iters,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job
);

  localparam JOB_W = `DL_JOB_W;
  localparam N_JOBS = `DL_NJOBS;
  localparam SLOT_W = `DL_SLOT_W;
  localparam N_SLOTS = `DL_NBLOCK_SLOTS;
  localparam LAYER_W = $clog2(N_LAYERS);
  localparam ITER_W = `DL_ITERS_W;
  localparam QM_W = `DL_QM_W;
  // A job parks in at most half of the 16 contexts of every engine
  localparam PARK_MAX = 8 * N_ENGINES;
  localparam SEQ_W = $clog2(PARK_MAX);

  // REs of the largest block: 4 PRBs of 12 subcarriers and 14 symbols
  localparam BLOCK_RES = 4 * 12 * 14;
  localparam COUNT_W = $clog2(BLOCK_RES + 1);
  localparam GZ_W = `DL_GZ_W;
  localparam Z_BUS = N_LANES * `DL_Z_W;
  localparam D_BUS = N_LANES * `DL_D_W;
  localparam X_BUS = N_LANES * `DL_X_W;
  localparam G_BUS = N_LANES * GZ_W;
  localparam GPP_W = GZ_W - 1;
  localparam COEF_W = GPP_W + `DL_RCP_W + `DL_RCP_E_W;
  localparam N_SOURCES = N_ENGINES + 1;
  localparam SOURCE_W = $clog2(N_SOURCES);

  // Tags that ride with the RE unchanged
  localparam SIDE_W = X_BUS + `DL_TAG_W + `DL_RE_W + 1 + `DL_LAYER_MASK_W + `DL_QM_VEC_W +
      `DL_LAYERS_W + `DL_CAP_W + 1 + 1;

  // Result record of an engine or of the bypass
  localparam RESULT_ITERS_LSB = 1;
  localparam RESULT_ALLOWANCE_LSB = RESULT_ITERS_LSB + ITER_W;
  localparam RESULT_SLOT_LSB = RESULT_ALLOWANCE_LSB + ITER_W;
  localparam RESULT_JOB_LSB = RESULT_SLOT_LSB + SLOT_W;
  localparam RESULT_SIDE_LSB = RESULT_JOB_LSB + JOB_W;
  localparam RESULT_D_LSB = RESULT_SIDE_LSB + SIDE_W;
  localparam RESULT_Z_LSB = RESULT_D_LSB + D_BUS;
  localparam RESULT_W = RESULT_Z_LSB + Z_BUS;

  // Coefficient broadcast. G columns go straight to every engine. G_pp and
  // the reciprocal of each layer are gathered into one row per slot, which
  // is written once the last layer has arrived.
  reg lcf_valid_reg;
  reg [SLOT_W-1:0] lcf_slot_reg;
  reg [LAYER_W-1:0] lcf_col_reg;
  reg [G_BUS-1:0] lcf_gcol_reg;
  reg [`DL_RCP_W-1:0] lcf_rcp_m_reg;
  reg [`DL_RCP_E_W-1:0] lcf_rcp_e_reg;
  reg [N_LAYERS*COEF_W-1:0] coef_row_reg;
  reg coef_row_valid_reg;
  reg [SLOT_W-1:0] coef_row_slot_reg;

  localparam integer LAST_LAYER_INDEX = N_LAYERS - 1;
  localparam [`DL_COORD_W-1:0] LAYER_COUNT = N_LAYERS[`DL_COORD_W-1:0];
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];

  wire lcf_in_range = (lcf_col < LAYER_COUNT);
  wire [GPP_W-1:0] lcf_gpp = lcf_gcol_reg[lcf_col_reg*GZ_W+:GPP_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      lcf_valid_reg <= 1'b0;
      coef_row_valid_reg <= 1'b0;
    end else begin
      lcf_valid_reg <= lcf_valid && lcf_in_range;
      coef_row_valid_reg <= lcf_valid_reg && (lcf_col_reg == LAST_LAYER);
    end
  end

  always @(posedge clk) begin
    lcf_slot_reg <= lcf_slot;
    lcf_col_reg <= lcf_col[LAYER_W-1:0];
    lcf_gcol_reg <= lcf_gcol;
    lcf_rcp_m_reg <= lcf_rcp_m;
    lcf_rcp_e_reg <= lcf_rcp_e;
    coef_row_slot_reg <= lcf_slot_reg;
  end

  // One enable per layer of the coefficient row
  genvar c;

  generate
    for (c = 0; c < N_LAYERS; c = c + 1) begin : g_coef_layer
      always @(posedge clk) begin
        if (lcf_valid_reg && (lcf_col_reg == c)) begin
          coef_row_reg[c*COEF_W+:COEF_W] <= {lcf_rcp_e_reg, lcf_rcp_m_reg, lcf_gpp};
        end
      end
    end
  endgenerate

  // Kill broadcast, registered here for the rest of the unit in the cycle
  // that the pool registers its own copy. An RE of the killed job may still
  // leave in the cycle the kill arrives, because dl_soft drops what it takes
  // in that cycle.
  reg kill_valid_reg;
  reg [JOB_W-1:0] kill_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
    end else begin
      kill_valid_reg <= kill_valid;
    end
  end

  always @(posedge clk) begin
    kill_job_reg <= kill_job;
  end

  // Edge register. An RE from dl_mf is registered here before the pool is
  // asked about it, because the pool's query path does not fit behind the
  // input budget. A killed RE is dropped here as it would be later on.
  reg edge_valid_reg;
  reg [JOB_W-1:0] edge_job_reg;
  reg [SLOT_W-1:0] edge_slot_reg;
  reg [`DL_TAG_W-1:0] edge_tag_reg;
  reg [`DL_RE_W-1:0] edge_re_reg;
  reg edge_mode_reg;
  reg [`DL_LAYER_MASK_W-1:0] edge_tp_reg;
  reg [`DL_QM_VEC_W-1:0] edge_qm_reg;
  reg [`DL_LAYERS_W-1:0] edge_layers_reg;
  reg [`DL_CAP_W-1:0] edge_cap_reg;
  reg edge_last_of_block_reg;
  reg edge_last_of_tile_reg;
  reg [Z_BUS-1:0] edge_z_reg;
  reg [D_BUS-1:0] edge_d_reg;
  reg [X_BUS-1:0] edge_x_reg;

  // Input register
  reg in_valid_reg;
  reg [JOB_W-1:0] in_job_reg;
  reg [SLOT_W-1:0] in_slot_reg;
  reg [`DL_TAG_W-1:0] in_tag_reg;
  reg [`DL_RE_W-1:0] in_re_reg;
  reg in_mode_reg;
  reg [`DL_LAYER_MASK_W-1:0] in_tp_reg;
  reg [`DL_QM_VEC_W-1:0] in_qm_reg;
  reg [`DL_LAYERS_W-1:0] in_layers_reg;
  reg [`DL_CAP_W-1:0] in_cap_reg;
  reg in_last_of_block_reg;
  reg in_last_of_tile_reg;
  reg [Z_BUS-1:0] in_z_reg;
  reg [D_BUS-1:0] in_d_reg;
  reg [X_BUS-1:0] in_x_reg;

  wire in_go;
  wire in_free = !in_valid_reg || in_go;
  wire in_killed = kill_valid_reg && (kill_job_reg == in_job_reg);
  wire mre_accept = mre_valid && mre_ready;
  wire mre_killed = kill_valid_reg && (kill_job_reg == mre_job);
  wire edge_accept = edge_valid_reg && in_free;
  wire edge_killed = kill_valid_reg && (kill_job_reg == edge_job_reg);

  // Not ready during reset or in the cycle it ends
  reg running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
    end
  end

  assign mre_ready = running_reg && (!edge_valid_reg || in_free);

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_valid_reg <= 1'b0;
    end else if (mre_ready) begin
      edge_valid_reg <= mre_valid && !mre_killed;
    end else if (edge_killed) begin
      edge_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mre_accept) begin
      edge_job_reg <= mre_job;
      edge_slot_reg <= mre_slot;
      edge_tag_reg <= mre_tag;
      edge_re_reg <= mre_re;
      edge_mode_reg <= mre_mode;
      edge_tp_reg <= mre_tp;
      edge_qm_reg <= mre_qm;
      edge_layers_reg <= mre_layers;
      edge_cap_reg <= mre_cap;
      edge_last_of_block_reg <= mre_last_of_block;
      edge_last_of_tile_reg <= mre_last_of_tile;
      edge_z_reg <= mre_z;
      edge_d_reg <= mre_d;
      edge_x_reg <= mre_x;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else if (in_free) begin
      in_valid_reg <= edge_valid_reg && !edge_killed;
    end
  end

  always @(posedge clk) begin
    if (edge_accept) begin
      in_job_reg <= edge_job_reg;
      in_slot_reg <= edge_slot_reg;
      in_tag_reg <= edge_tag_reg;
      in_re_reg <= edge_re_reg;
      in_mode_reg <= edge_mode_reg;
      in_tp_reg <= edge_tp_reg;
      in_qm_reg <= edge_qm_reg;
      in_layers_reg <= edge_layers_reg;
      in_cap_reg <= edge_cap_reg;
      in_last_of_block_reg <= edge_last_of_block_reg;
      in_last_of_tile_reg <= edge_last_of_tile_reg;
      in_z_reg <= edge_z_reg;
      in_d_reg <= edge_d_reg;
      in_x_reg <= edge_x_reg;
    end
  end

  // Budget pool. It answers for the RE that the input register takes, so it
  // sees the register's next job and cap.
  wire [JOB_W-1:0] in_job_next = edge_accept ? edge_job_reg : in_job_reg;
  wire [`DL_CAP_W-1:0] in_cap_next = edge_accept ? edge_cap_reg : in_cap_reg;
  wire [ITER_W-1:0] in_allowance;
  wire in_pool_park;
  wire in_pool_hold;
  wire [SEQ_W-1:0] in_seq;
  wire in_las = (in_mode_reg == `DL_MODE_LAS);
  wire in_park = in_las && in_pool_park;
  wire in_wait = in_las && in_pool_hold;
  wire [N_ENGINES-1:0] engine_push;
  wire hold_valid;
  wire engine_take_valid = |engine_push;
  wire [JOB_W-1:0] engine_take_job = in_job_reg;
  wire park_valid = engine_take_valid && in_park;
  wire [JOB_W-1:0] park_job = in_job_reg;
  wire pool_resolve_valid;
  wire [JOB_W-1:0] pool_resolve_job;
  wire [SEQ_W-1:0] pool_resolve_seq;
  wire [ITER_W-1:0] pool_resolve_allowance;
  wire pool_resolve_final;
  wire [N_ENGINES-1:0] leave_valid;
  wire [N_ENGINES*JOB_W-1:0] leave_job;
  wire [N_ENGINES*SEQ_W-1:0] leave_seq;
  wire [N_ENGINES*ITER_W-1:0] leave_iters;
  wire [N_JOBS-1:0] early_leave;
  wire credit_valid;
  wire [JOB_W-1:0] credit_job;
  wire [ITER_W-1:0] credit_allowance;
  wire [ITER_W-1:0] credit_iters;

  dl_las_pool #(
      .N_ENGINES(N_ENGINES),
      .PARK_MAX (PARK_MAX),
      .SEQ_W    (SEQ_W)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .budget_valid(budget_valid),
      .budget_job(budget_job),
      .budget_iters(budget_iters),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .query_job_next(in_job_next),
      .query_cap_next(in_cap_next),
      .query_allowance(in_allowance),
      .query_park(in_pool_park),
      .query_hold(in_pool_hold),
      .query_seq(in_seq),
      .take_valid(engine_take_valid && !in_park),
      .take_job(engine_take_job),
      .take_allowance(in_allowance),
      .park_valid(park_valid),
      .park_job(park_job),
      .park_cap(in_cap_reg),
      .park_limit(in_allowance),
      .resolve_valid(pool_resolve_valid),
      .resolve_final(pool_resolve_final),
      .resolve_job(pool_resolve_job),
      .resolve_seq(pool_resolve_seq),
      .resolve_allowance(pool_resolve_allowance),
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

  // Allowance broadcast to the engines, registered in the pool
  wire resolve_valid = pool_resolve_valid && pool_resolve_final;
  wire [JOB_W-1:0] resolve_job = pool_resolve_job;
  wire [ITER_W-1:0] resolve_allowance = pool_resolve_allowance;

  reg [N_LAYERS-1:0] in_search;
  integer layer;

  always @(*) begin
    for (layer = 0; layer < N_LAYERS; layer = layer + 1) begin
      in_search[layer] = (layer < in_layers_reg) && !in_tp_reg[layer];
    end
  end

  wire [SIDE_W-1:0] in_side = {
    in_x_reg,
    in_tag_reg,
    in_re_reg,
    in_mode_reg,
    in_tp_reg,
    in_qm_reg,
    in_layers_reg,
    in_cap_reg,
    in_last_of_block_reg,
    in_last_of_tile_reg
  };

  // Dispatch
  wire in_bypass = !in_las || (!in_park && !in_wait && (in_allowance == {ITER_W{1'b0}}));
  wire [N_ENGINES-1:0] engine_ready;
  wire [N_ENGINES-1:0] engine_free;
  wire [N_ENGINES-1:0] prefer = engine_ready & engine_free;
  wire [N_ENGINES-1:0] candidates = (|prefer) ? prefer : engine_ready;
  wire [N_ENGINES-1:0] engine_pick = candidates & ~(candidates - 1'b1);
  wire bypass_ready;

  wire in_space = in_bypass ? bypass_ready : (|engine_ready);

  // An RE held at the input for its job's parking limit
  assign hold_valid = in_valid_reg && !in_killed && in_wait;
  assign in_go = in_valid_reg && !hold_valid && (in_killed || in_space);

  wire dispatch = in_valid_reg && !in_killed && !in_wait;
  wire bypass_push = dispatch && in_bypass;

  assign engine_push = (dispatch && !in_bypass) ? engine_pick : {N_ENGINES{1'b0}};

  // Engines and bypass
  wire [N_SOURCES-1:0] source_valid;
  wire [N_SOURCES-1:0] source_ready;
  wire [N_SOURCES*RESULT_W-1:0] source_data;

  genvar e;
  generate
    for (e = 0; e < N_ENGINES; e = e + 1) begin : g_engine
      dl_las_engine #(
          .N_LAYERS(N_LAYERS),
          .N_LANES (N_LANES),
          .SIDE_W  (SIDE_W),
          .ITER_W  (ITER_W),
          .SEQ_W   (SEQ_W)
      ) u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .cf_g_valid(lcf_valid_reg),
          .cf_g_slot(lcf_slot_reg),
          .cf_g_col(lcf_col_reg),
          .cf_g_data(lcf_gcol_reg),
          .cf_row_valid(coef_row_valid_reg),
          .cf_row_slot(coef_row_slot_reg),
          .cf_row_data(coef_row_reg),
          .s_valid(engine_push[e]),
          .s_ready(engine_ready[e]),
          .free_context(engine_free[e]),
          .s_z(in_z_reg),
          .s_d(in_d_reg),
          .s_job(in_job_reg),
          .s_slot(in_slot_reg),
          .s_qm(in_qm_reg[QM_W*N_LAYERS-1:0]),
          .s_search(in_search),
          .s_allowance(in_allowance),
          .s_park(in_park),
          .s_seq(in_seq),
          .s_side(in_side),
          .rs_valid(pool_resolve_valid),
          .rs_final(pool_resolve_final),
          .rs_job(pool_resolve_job),
          .rs_seq(pool_resolve_seq),
          .rs_allowance(pool_resolve_allowance),
          .leave_valid(leave_valid[e]),
          .leave_job(leave_job[e*JOB_W+:JOB_W]),
          .leave_seq(leave_seq[e*SEQ_W+:SEQ_W]),
          .leave_iters(leave_iters[e*ITER_W+:ITER_W]),
          .m_valid(source_valid[e]),
          .m_ready(source_ready[e]),
          .m_z(source_data[e*RESULT_W+RESULT_Z_LSB+:Z_BUS]),
          .m_d(source_data[e*RESULT_W+RESULT_D_LSB+:D_BUS]),
          .m_job(source_data[e*RESULT_W+RESULT_JOB_LSB+:JOB_W]),
          .m_slot(source_data[e*RESULT_W+RESULT_SLOT_LSB+:SLOT_W]),
          .m_allowance(source_data[e*RESULT_W+RESULT_ALLOWANCE_LSB+:ITER_W]),
          .m_iters(source_data[e*RESULT_W+RESULT_ITERS_LSB+:ITER_W]),
          .m_converged(source_data[e*RESULT_W]),
          .m_side(source_data[e*RESULT_W+RESULT_SIDE_LSB+:SIDE_W]),
          .kill_valid(kill_valid_reg),
          .kill_job(kill_job_reg)
      );
    end
  endgenerate

  dl_las_queue #(
      .WIDTH  (RESULT_W),
      .JOB_LSB(RESULT_JOB_LSB)
  ) u_bypass (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bypass_push),
      .s_ready(bypass_ready),
      .s_data({
        in_z_reg, in_d_reg, in_side, in_job_reg, in_slot_reg, {ITER_W{1'b0}}, {ITER_W{1'b0}}, 1'b0
      }),
      .m_valid(source_valid[N_ENGINES]),
      .m_ready(source_ready[N_ENGINES]),
      .m_data(source_data[N_ENGINES*RESULT_W+:RESULT_W]),
      .kill_valid(kill_valid_reg),
      .kill_job(kill_job_reg)
  );

  // Round robin over engines and bypass: the first requester at or above the
  // pointer, else the first one below it
  localparam integer LAST_SOURCE_INDEX = N_SOURCES - 1;
  localparam [SOURCE_W-1:0] LAST_SOURCE = LAST_SOURCE_INDEX[SOURCE_W-1:0];
  localparam [SOURCE_W-1:0] BYPASS_SOURCE = N_ENGINES[SOURCE_W-1:0];

  reg [SOURCE_W-1:0] grant_ptr_reg;
  reg [N_SOURCES-1:0] grant;
  reg [SOURCE_W-1:0] grant_index;
  reg [SOURCE_W-1:0] upper_index;
  reg [SOURCE_W-1:0] lower_index;
  reg upper_found;
  reg lower_found;
  reg grant_found;
  integer source;

  always @(*) begin
    upper_index = {SOURCE_W{1'b0}};
    lower_index = {SOURCE_W{1'b0}};
    upper_found = 1'b0;
    lower_found = 1'b0;
    for (source = N_SOURCES - 1; source >= 0; source = source - 1) begin
      if (source_valid[source]) begin
        lower_index = source[SOURCE_W-1:0];
        lower_found = 1'b1;
        if (source[SOURCE_W-1:0] >= grant_ptr_reg) begin
          upper_index = source[SOURCE_W-1:0];
          upper_found = 1'b1;
        end
      end
    end
    grant_index = upper_found ? upper_index : lower_index;
    grant_found = upper_found || lower_found;
    grant = {N_SOURCES{1'b0}};
    if (grant_found) begin
      grant[grant_index] = 1'b1;
    end
  end

  // Output register
  reg out_valid_reg;
  reg [RESULT_W-1:0] out_result_reg;
  reg out_engine_reg;
  reg out_last_of_block_reg;

  wire [JOB_W-1:0] out_job = out_result_reg[RESULT_JOB_LSB+:JOB_W];
  wire out_killed = kill_valid_reg && (kill_job_reg == out_job);
  wire out_load = grant_found && (!out_valid_reg || lre_ready);
  wire [RESULT_W-1:0] pick = source_data[grant_index*RESULT_W+:RESULT_W];
  wire [SLOT_W-1:0] pick_slot = pick[RESULT_SLOT_LSB+:SLOT_W];

  // Iterations go back to the pool as an engine result is taken. A parked RE
  // that was given 0, or that left before its allowance was decided, carries
  // allowance 0 and is settled in the pool otherwise.
  assign credit_job = pick[RESULT_JOB_LSB+:JOB_W];
  assign credit_allowance = pick[RESULT_ALLOWANCE_LSB+:ITER_W];
  assign credit_iters = pick[RESULT_ITERS_LSB+:ITER_W];
  assign credit_valid = out_load && (grant_index != BYPASS_SOURCE) &&
      (credit_allowance != {ITER_W{1'b0}});

  assign source_ready = out_load ? grant : {N_SOURCES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_ptr_reg <= {SOURCE_W{1'b0}};
    end else if (out_load) begin
      grant_ptr_reg <= (grant_index == LAST_SOURCE) ? {SOURCE_W{1'b0}} : grant_index + 1'b1;
    end
  end

  // Block slot counts: REs of each slot inside dl_las
  reg [COUNT_W-1:0] slot_count_reg[0:N_SLOTS-1];
  reg [N_SLOTS-1:0] slot_last_reg;
  reg [JOB_W-1:0] slot_job_reg[0:N_SLOTS-1];

  wire enter = edge_accept && !edge_killed;
  wire pick_last = slot_last_reg[pick_slot] && (slot_count_reg[pick_slot] == 1);
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= 1'b1;
    end else if (lre_ready || out_killed) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_result_reg <= pick;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_engine_reg <= 1'b0;
      out_last_of_block_reg <= 1'b0;
    end else if (out_load) begin
      out_engine_reg <= (grant_index != BYPASS_SOURCE);
      out_last_of_block_reg <= pick_last;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_last_reg <= {N_SLOTS{1'b0}};
      for (slot = 0; slot < N_SLOTS; slot = slot + 1) begin
        slot_count_reg[slot] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < N_SLOTS; slot = slot + 1) begin
        if (kill_valid_reg && (slot_job_reg[slot] == kill_job_reg) &&
            !(enter && (edge_slot_reg == slot[SLOT_W-1:0]))) begin
          slot_count_reg[slot] <= {COUNT_W{1'b0}};
          slot_last_reg[slot]  <= 1'b0;
        end else begin
          slot_count_reg[slot] <= slot_count_reg[slot]
              + {{(COUNT_W - 1) {1'b0}}, enter && (edge_slot_reg == slot[SLOT_W-1:0])}
              - {{(COUNT_W - 1) {1'b0}}, out_load && (pick_slot == slot[SLOT_W-1:0])};
          if (enter && (edge_slot_reg == slot[SLOT_W-1:0]) && edge_last_of_block_reg) begin
            slot_last_reg[slot] <= 1'b1;
          end else if (out_load && (pick_slot == slot[SLOT_W-1:0]) && pick_last) begin
            slot_last_reg[slot] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (enter) begin
      slot_job_reg[edge_slot_reg] <= edge_job_reg;
    end
  end

  // Output fields
  wire [SIDE_W-1:0] out_side = out_result_reg[RESULT_SIDE_LSB+:SIDE_W];
  wire [ITER_W-1:0] out_allowance = out_result_reg[RESULT_ALLOWANCE_LSB+:ITER_W];
  wire out_converged = out_result_reg[0];
  wire out_unused_last_of_block;
  wire out_last_of_tile;

  assign {
    lre_x,
    lre_tag,
    lre_re,
    lre_mode,
    lre_tp,
    lre_qm,
    lre_layers,
    lre_cap,
    out_unused_last_of_block,
    out_last_of_tile
  } = out_side;

  // The tile flag is held low while the output is empty, so it is known
  // from reset like the block flag.
  assign lre_last_of_tile = out_valid_reg && out_last_of_tile;

  // An engine result keeps the search unless the allowance was cut below
  // the cap and the RE did not converge.
  wire out_degraded = out_engine_reg ? (!out_converged && (out_allowance != lre_cap))
      : (lre_mode == `DL_MODE_LAS);

  assign lre_valid = out_valid_reg && !out_killed;
  assign lre_job = out_job;
  assign lre_slot = out_result_reg[RESULT_SLOT_LSB+:SLOT_W];
  assign lre_last_of_block = out_last_of_block_reg;
  assign lre_z = out_result_reg[RESULT_Z_LSB+:Z_BUS];
  assign lre_d = out_result_reg[RESULT_D_LSB+:D_BUS];
  assign lre_iters = out_result_reg[RESULT_ITERS_LSB+:ITER_W];
  assign lre_searched = out_engine_reg && !out_degraded;
  assign lre_degraded = out_degraded;

endmodule
