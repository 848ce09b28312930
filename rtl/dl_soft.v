// Soft output: 8-bit max-log LLRs of every layer of an RE
//
// An RE takes two cycles, the real coordinates of all layers in the first
// and the imaginary ones in the second, through one dl_soft_coord per layer.
// Results wait in a queue for dl_tile, and an RE is only taken while the queue
// has room for everything in flight. When the RE that dl_las marked as the
// last of its block leaves, the block slot is released.
`include "dl_defs.vh"

module dl_soft #(
    parameter N_LAYERS = 16,
    parameter N_LANES  = 2 * N_LAYERS
) (
    input wire clk,
    input wire rst_n,

    // coefficient broadcast from dl_chan
    input wire scf_valid,
    input wire [`DL_SLOT_W-1:0] scf_slot,
    input wire [`DL_CHAN_LAYER_W-1:0] scf_layer,
    input wire [`DL_GZ_W-2:0] scf_gpp,
    input wire [`DL_RCP_W-1:0] scf_inv_mu_m,
    input wire [`DL_RCP_E_W-1:0] scf_inv_mu_e,
    input wire [`DL_RCP_W-1:0] scf_llr_m,
    input wire [`DL_SCALE_E_W-1:0] scf_llr_e,
    input wire [`DL_RCP_W-1:0] scf_inv_sigma2_m,
    input wire [`DL_RCP_E_W-1:0] scf_inv_sigma2_e,

    // REs from dl_las
    input wire lre_valid,
    output wire lre_ready,
    input wire [`DL_JOB_W-1:0] lre_job,
    input wire [`DL_SLOT_W-1:0] lre_slot,
    input wire [`DL_TAG_W-1:0] lre_tag,
    input wire [`DL_RE_W-1:0] lre_re,
    input wire lre_mode,
    input wire [`DL_LAYER_MASK_W-1:0] lre_tp,
    input wire [`DL_QM_VEC_W-1:0] lre_qm,
    input wire [`DL_LAYERS_W-1:0] lre_layers,
    input wire [`DL_CAP_W-1:0] lre_cap,
    input wire lre_last_of_block,
    input wire lre_last_of_tile,
    input wire [N_LANES*`DL_Z_W-1:0] lre_z,
    input wire [N_LANES*`DL_D_W-1:0] lre_d,
    input wire [N_LANES*`DL_X_W-1:0] lre_x,
    input wire lre_searched,
    input wire lre_degraded,
    input wire [`DL_ITERS_W-1:0] lre_iters,

    // LLRs to dl_tile
    output wire llr_valid,
    input wire llr_ready,
    output wire [`DL_JOB_W-1:0] llr_job,
    output wire [`DL_TAG_W-1:0] llr_tag,
    output wire [`DL_RE_W-1:0] llr_re,
    output wire [N_LAYERS*`DL_RE_LLR_W-1:0] llr_data,

    output reg slot_free_valid,
    output reg [`DL_SLOT_W-1:0] slot_free_slot,

    output reg racc_valid,
    output reg [`DL_JOB_W-1:0] racc_job,
    output reg [`DL_ITERS_W-1:0] racc_iters,
    output reg racc_degraded,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job
);

  localparam JOB_W = `DL_JOB_W;
  localparam SLOT_W = `DL_SLOT_W;
  localparam N_SLOTS = `DL_NBLOCK_SLOTS;
  localparam LAYER_W = $clog2(N_LAYERS);
  localparam BROADCAST_LAYER_W = `DL_CHAN_LAYER_W;
  localparam Z_W = `DL_Z_W;
  localparam D_W = `DL_D_W;
  localparam X_W = `DL_X_W;
  localparam GPP_W = `DL_GZ_W - 1;
  localparam RCP_W = `DL_RCP_W;
  localparam RCP_E_W = `DL_RCP_E_W;
  localparam SCALE_E_W = `DL_SCALE_E_W;
  localparam LAYER_COEF_W = GPP_W + SCALE_E_W + RCP_W + RCP_E_W + RCP_W;
  localparam ROW_W = N_LAYERS * LAYER_COEF_W + RCP_E_W + RCP_W;
  localparam LATENCY = 9;
  localparam IN_FLIGHT_W = $clog2(LATENCY + 2);
  localparam LLR_W = `DL_LLR_W;
  localparam BITS = `DL_COORD_BITS;
  localparam COORD_LLR_W = BITS * LLR_W;
  localparam LAYER_LLR_W = `DL_RE_LLR_W;
  localparam [SCALE_E_W-1:0] LLR_SHIFT_BIAS = 18;
  localparam [SCALE_E_W-1:0] SIGMA_SHIFT_BIAS = 2;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_SPACE = QUEUE_DEPTH + 2;
  localparam QUEUE_USED_W = $clog2(QUEUE_DEPTH) + 2;
  localparam QM_W = `DL_QM_W;
  localparam integer LAST_LAYER_INDEX = N_LAYERS - 1;
  localparam [LAYER_W-1:0] LAST_LAYER = LAST_LAYER_INDEX[LAYER_W-1:0];
  localparam [`DL_LAYERS_W-1:0] LAYER_COUNT = N_LAYERS[`DL_LAYERS_W-1:0];

  // Kill broadcast, registered on entry. Work of the job that moves on in the
  // kill cycle itself is caught by the job compares in the cycle after.
  reg kill_valid_reg;
  reg [JOB_W-1:0] kill_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
    end else begin
      kill_valid_reg <= kill_valid;
    end
    kill_job_reg <= kill_job;
  end

  // Coefficient broadcast, gathered into one row per slot
  reg scf_valid_reg;
  reg [SLOT_W-1:0] scf_slot_reg;
  reg [LAYER_W-1:0] scf_layer_reg;
  reg [LAYER_COEF_W-1:0] scf_layer_coef_reg;
  reg [RCP_E_W+RCP_W-1:0] scf_sigma_reg;
  reg [N_LAYERS*LAYER_COEF_W-1:0] row_reg;
  reg row_valid_reg;
  reg [SLOT_W-1:0] row_slot_reg;
  reg [RCP_E_W+RCP_W-1:0] row_sigma_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scf_valid_reg <= 1'b0;
      row_valid_reg <= 1'b0;
    end else begin
      scf_valid_reg <= scf_valid && ({{(`DL_LAYERS_W - BROADCAST_LAYER_W) {1'b0}}, scf_layer} < LAYER_COUNT);
      row_valid_reg <= scf_valid_reg && (scf_layer_reg == LAST_LAYER);
    end
  end

  always @(posedge clk) begin
    scf_slot_reg <= scf_slot;
    scf_layer_reg <= scf_layer[LAYER_W-1:0];
    scf_layer_coef_reg <= {scf_gpp, scf_llr_e, scf_llr_m, scf_inv_mu_e, scf_inv_mu_m};
    scf_sigma_reg <= {scf_inv_sigma2_e, scf_inv_sigma2_m};
    row_slot_reg <= scf_slot_reg;
    row_sigma_reg <= scf_sigma_reg;
  end

  // One enable per layer of the row
  genvar layer;

  generate
    for (layer = 0; layer < N_LAYERS; layer = layer + 1) begin : g_row_layer
      always @(posedge clk) begin
        if (scf_valid_reg && (scf_layer_reg == layer)) begin
          row_reg[layer*LAYER_COEF_W+:LAYER_COEF_W] <= scf_layer_coef_reg;
        end
      end
    end
  endgenerate

  wire [ROW_W-1:0] coef_row;
  wire lre_accept = lre_valid && lre_ready;

  dl_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(N_SLOTS)
  ) u_coef (
      .clk(clk),
      .wr_en(row_valid_reg),
      .wr_addr(row_slot_reg),
      .wr_data({row_sigma_reg, row_reg}),
      .rd_en(lre_accept),
      .rd_addr(lre_slot),
      .rd_data(coef_row)
  );

  // RE held for its two passes
  reg hold_valid_reg;
  reg hold_pass_reg;
  reg [JOB_W-1:0] hold_job_reg;
  reg [SLOT_W-1:0] hold_slot_reg;
  reg [`DL_TAG_W-1:0] hold_tag_reg;
  reg [`DL_RE_W-1:0] hold_re_reg;
  reg [`DL_LAYER_MASK_W-1:0] hold_tp_reg;
  reg [`DL_QM_VEC_W-1:0] hold_qm_reg;
  reg [`DL_LAYERS_W-1:0] hold_layers_reg;
  reg hold_last_reg;
  reg [N_LANES*Z_W-1:0] hold_z_reg;
  reg [N_LANES*D_W-1:0] hold_d_reg;
  reg [N_LANES*X_W-1:0] hold_x_reg;
  reg hold_searched_reg;
  reg hold_degraded_reg;
  reg [`DL_ITERS_W-1:0] hold_iters_reg;

  wire hold_killed = kill_valid_reg && (kill_job_reg == hold_job_reg);
  wire issue = hold_valid_reg && !hold_killed;

  // Space check: REs in flight plus queued results must fit the queue
  reg [LATENCY:1] pipe_valid_reg;
  reg [LATENCY:1] pipe_pass_reg;
  wire [QUEUE_USED_W-1:0] queue_used;
  reg [IN_FLIGHT_W-1:0] in_flight;
  integer stage;

  always @(*) begin
    in_flight = {{(IN_FLIGHT_W - 1) {1'b0}}, hold_valid_reg};
    for (stage = 1; stage <= LATENCY; stage = stage + 1) begin
      in_flight = in_flight + {{(IN_FLIGHT_W - 1) {1'b0}}, pipe_valid_reg[stage] && pipe_pass_reg[stage]};
    end
  end

  wire room = ({1'b0, queue_used} + {1'b0, in_flight}) < QUEUE_SPACE;

  // Not ready during reset or in the cycle it ends
  reg  running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else begin
      running_reg <= 1'b1;
    end
  end

  assign lre_ready = running_reg && room && (!hold_valid_reg || hold_pass_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_pass_reg  <= 1'b0;
    end else if (lre_accept) begin
      hold_valid_reg <= !(kill_valid_reg && (kill_job_reg == lre_job));
      hold_pass_reg  <= 1'b0;
    end else if (hold_killed || hold_pass_reg) begin
      hold_valid_reg <= 1'b0;
      hold_pass_reg  <= 1'b0;
    end else if (hold_valid_reg) begin
      hold_pass_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (lre_accept) begin
      hold_job_reg <= lre_job;
      hold_slot_reg <= lre_slot;
      hold_tag_reg <= lre_tag;
      hold_re_reg <= lre_re;
      hold_tp_reg <= lre_tp;
      hold_qm_reg <= lre_qm;
      hold_layers_reg <= lre_layers;
      hold_last_reg <= lre_last_of_block;
      hold_z_reg <= lre_z;
      hold_d_reg <= lre_d;
      hold_x_reg <= lre_x;
      hold_searched_reg <= lre_searched;
      hold_degraded_reg <= lre_degraded;
      hold_iters_reg <= lre_iters;
    end
  end

  // Coordinate units, one per layer
  wire [RCP_E_W+RCP_W-1:0] sigma = coef_row[ROW_W-1-:RCP_E_W+RCP_W];
  wire [N_LAYERS*COORD_LLR_W-1:0] unit_llr;

  genvar l;
  generate
    for (l = 0; l < N_LAYERS; l = l + 1) begin : g_layer
      localparam REAL = l;
      localparam IMAG = N_LAYERS + l;

      wire [LAYER_COEF_W-1:0] coef = coef_row[l*LAYER_COEF_W+:LAYER_COEF_W];
      wire [RCP_W-1:0] mu_m = coef[RCP_W-1:0];
      wire [RCP_E_W-1:0] mu_e = coef[RCP_W+:RCP_E_W];
      wire [RCP_W-1:0] llr_m = coef[RCP_W+RCP_E_W+:RCP_W];
      wire signed [SCALE_E_W-1:0] llr_e = coef[2*RCP_W+RCP_E_W+:SCALE_E_W];
      wire [GPP_W-1:0] gpp = coef[LAYER_COEF_W-1-:GPP_W];
      wire [RCP_W-1:0] sigma_m = sigma[RCP_W-1:0];
      wire [RCP_E_W-1:0] sigma_e = sigma[RCP_W+:RCP_E_W];

      wire search = hold_searched_reg && !hold_tp_reg[l];
      wire [SCALE_E_W-1:0] llr_shift = llr_e + LLR_SHIFT_BIAS;
      wire [SCALE_E_W-1:0] sigma_shift = {{(SCALE_E_W - RCP_E_W) {1'b0}}, sigma_e} - SIGMA_SHIFT_BIAS;

      dl_soft_coord u_coord (
          .clk(clk),
          .x(hold_pass_reg ? hold_x_reg[IMAG*X_W+:X_W] : hold_x_reg[REAL*X_W+:X_W]),
          .d(hold_pass_reg ? hold_d_reg[IMAG*D_W+:D_W] : hold_d_reg[REAL*D_W+:D_W]),
          .z(hold_pass_reg ? hold_z_reg[IMAG*Z_W+:Z_W] : hold_z_reg[REAL*Z_W+:Z_W]),
          .qm(hold_qm_reg[QM_W*l+:QM_W]),
          .search(search),
          .gpp(gpp),
          .mu_m(mu_m),
          .mu_e(mu_e),
          .scale_m(search ? sigma_m : llr_m),
          .scale_shift(search ? sigma_shift : llr_shift),
          .llr(unit_llr[l*COORD_LLR_W+:COORD_LLR_W])
      );
    end
  endgenerate

  // Control beside the coordinate units
  localparam TAGS_W = JOB_W + SLOT_W + `DL_TAG_W + `DL_RE_W + `DL_LAYERS_W + 1 + `DL_ITERS_W + 1;

  reg [TAGS_W*LATENCY-1:0] pipe_tags_reg;
  wire [TAGS_W-1:0] hold_tags = {
    hold_job_reg,
    hold_slot_reg,
    hold_tag_reg,
    hold_re_reg,
    hold_layers_reg,
    hold_last_reg,
    hold_iters_reg,
    hold_degraded_reg
  };

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= {LATENCY{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[LATENCY-1:1], issue};
      if (kill_valid_reg) begin
        for (k = 1; k < LATENCY; k = k + 1) begin
          if (pipe_tags_reg[(k-1)*TAGS_W+TAGS_W-1-:JOB_W] == kill_job_reg) begin
            pipe_valid_reg[k+1] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    pipe_pass_reg <= {pipe_pass_reg[LATENCY-1:1], hold_pass_reg};
    pipe_tags_reg <= {pipe_tags_reg[TAGS_W*(LATENCY-1)-1:0], hold_tags};
  end

  // Pair the two passes of an RE
  wire out_valid = pipe_valid_reg[LATENCY];
  wire out_pass = pipe_pass_reg[LATENCY];
  wire [TAGS_W-1:0] out_tags = pipe_tags_reg[TAGS_W*LATENCY-1-:TAGS_W];
  wire [JOB_W-1:0] out_job = out_tags[TAGS_W-1-:JOB_W];
  wire out_killed = kill_valid_reg && (kill_job_reg == out_job);
  wire [`DL_LAYERS_W-1:0] out_layers = out_tags[TAGS_W-JOB_W-SLOT_W-`DL_TAG_W-`DL_RE_W-1-:`DL_LAYERS_W];

  reg [N_LAYERS*COORD_LLR_W-1:0] real_llr_reg;

  always @(posedge clk) begin
    if (out_valid && !out_pass) begin
      real_llr_reg <= unit_llr;
    end
  end

  wire [N_LAYERS*LAYER_LLR_W-1:0] merged;

  generate
    for (l = 0; l < N_LAYERS; l = l + 1) begin : g_merge
      localparam [`DL_LAYERS_W-1:0] LAYER = l;
      wire used = (LAYER < out_layers);
      genvar i;
      for (i = 0; i < BITS; i = i + 1) begin : g_bit
        assign merged[l*LAYER_LLR_W+2*LLR_W*i+:LLR_W] =
            used ? real_llr_reg[l*COORD_LLR_W+LLR_W*i+:LLR_W] : {LLR_W{1'b0}};
        assign merged[l*LAYER_LLR_W+2*LLR_W*i+LLR_W+:LLR_W] =
            used ? unit_llr[l*COORD_LLR_W+LLR_W*i+:LLR_W] : {LLR_W{1'b0}};
      end
    end
  endgenerate

  // Result queue
  localparam RESULT_W = TAGS_W + N_LAYERS * LAYER_LLR_W;

  wire push = out_valid && out_pass && !out_killed;
  wire queue_valid;
  wire [RESULT_W-1:0] queue_data;
  wire [TAGS_W-1:0] queue_tags = queue_data[RESULT_W-1-:TAGS_W];

  dl_soft_fifo #(
      .WIDTH  (RESULT_W),
      .DEPTH  (QUEUE_DEPTH),
      .JOB_LSB(RESULT_W - JOB_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(push),
      .s_data({out_tags, merged}),
      .m_valid(queue_valid),
      .m_ready(llr_ready),
      .m_data(queue_data),
      .used(queue_used),
      .kill_valid(kill_valid_reg),
      .kill_job(kill_job_reg)
  );

  wire [JOB_W-1:0] queue_job;
  wire [SLOT_W-1:0] queue_slot;
  wire [`DL_LAYERS_W-1:0] queue_layers;
  wire queue_last;
  wire [`DL_ITERS_W-1:0] queue_iters;
  wire queue_degraded;

  assign {
    queue_job,
    queue_slot,
    llr_tag,
    llr_re,
    queue_layers,
    queue_last,
    queue_iters,
    queue_degraded
  } = queue_tags;

  // Fields that the soft output passes over, and layers above the build size
  wire unused_fields = ^{lre_mode, lre_cap, lre_last_of_tile, queue_layers, hold_tp_reg, hold_qm_reg};

  assign llr_valid = queue_valid;
  assign llr_job   = queue_job;
  assign llr_data  = queue_data[N_LAYERS*LAYER_LLR_W-1:0];

  // Slot release and RE accounting when an RE leaves
  wire llr_done = llr_valid && llr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_free_valid <= 1'b0;
      racc_valid <= 1'b0;
    end else begin
      slot_free_valid <= llr_done && queue_last;
      racc_valid <= llr_done;
    end
  end

  always @(posedge clk) begin
    if (llr_done) begin
      slot_free_slot <= queue_slot;
      racc_job <= queue_job;
      racc_iters <= queue_iters;
      racc_degraded <= queue_degraded;
    end
  end

endmodule
