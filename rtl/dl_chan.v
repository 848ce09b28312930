// Channel block unit
//
// A block passes three stages. The front stage reads and scales H and forms
// the Gram matrix, the factor stage runs LDL^H and the inverse while it
// broadcasts G to dl_las, and the result stage derives the per-layer values,
// sends the dl_soft broadcast and the SINR record and commits the dl_mf bank.
// Each stage hands its block to the next when that one is free, so up to
// three blocks are in flight and the slowest stage sets the pace. The three
// stages share one array of complex MACs.
`include "dl_defs.vh"

module dl_chan #(
    parameter N_STREAMS = 32,
    parameter N_LAYERS  = 16,
    parameter CHAN_MACS = 32
) (
    input wire clk,
    input wire rst_n,

    // Block command
    input wire blk_valid,
    output wire blk_ready,
    input wire [`DL_JOB_W-1:0] blk_job,
    // The cell travels with the command but nothing here depends on it
    input wire [`DL_CELL_W-1:0] blk_cell,
    input wire [`DL_LAYERS_W-1:0] blk_layers,
    input wire [`DL_STREAMS_W-1:0] blk_streams,
    input wire [`DL_QM_VEC_W-1:0] blk_qm,
    input wire [`DL_LAYER_MASK_W-1:0] blk_tp,
    input wire blk_mode,
    input wire [`DL_CAP_W-1:0] blk_cap,
    input wire [`DL_NOISE_W-1:0] blk_noise,
    input wire [`DL_HENTRY_W-1:0] blk_hentry,
    input wire [`DL_BLOCK_TILES_W-1:0] blk_ntiles,
    input wire [`DL_PRB_W-1:0] blk_block,

    // H store
    output wire chan_h_rd,
    output wire [`DL_HENTRY_W-1:0] chan_h_entry,
    output wire [`DL_CHAN_H_BEAT_W-1:0] chan_h_beat,
    input wire [`DL_DATA_W-1:0] chan_h_data,
    output wire hdone_valid,
    output wire [`DL_HENTRY_W-1:0] hdone_entry,

    // Block slot release
    input wire slot_free_valid,
    input wire [`DL_SLOT_W-1:0] slot_free_slot,

    // Job kill
    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // dl_las broadcast
    output wire lcf_valid,
    output wire [`DL_SLOT_W-1:0] lcf_slot,
    output wire [`DL_COORD_W-1:0] lcf_col,
    output wire [2*N_LAYERS*`DL_GZ_W-1:0] lcf_gcol,
    output wire [`DL_RCP_W-1:0] lcf_rcp_m,
    output wire [`DL_RCP_E_W-1:0] lcf_rcp_e,

    // dl_soft broadcast
    output wire scf_valid,
    output wire [`DL_SLOT_W-1:0] scf_slot,
    output wire [`DL_CHAN_LAYER_W-1:0] scf_layer,
    output wire [`DL_GZ_W-2:0] scf_gpp,
    output wire [`DL_RCP_W-1:0] scf_inv_mu_m,
    output wire [`DL_RCP_E_W-1:0] scf_inv_mu_e,
    output wire [`DL_RCP_W-1:0] scf_llr_m,
    output wire [`DL_SCALE_E_W-1:0] scf_llr_e,
    output wire [`DL_RCP_W-1:0] scf_inv_sigma2_m,
    output wire [`DL_RCP_E_W-1:0] scf_inv_sigma2_e,

    // SINR record
    output wire sinr_valid,
    input wire sinr_ready,
    output wire [`DL_JOB_W-1:0] sinr_job,
    output wire [`DL_PRB_W-1:0] sinr_block,
    output wire [`DL_CHAN_SINR_REC_W-1:0] sinr_data,

    // Singular block
    output wire chan_singular_valid,
    output wire [`DL_JOB_W-1:0] chan_singular_job,

    // dl_mf coefficient banks
    input wire [`DL_CHAN_BANKS-1:0] mfb_free,
    output wire mfh_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfh_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfh_wr_row,
    output wire mfh_wr_beat,
    output wire [`DL_DATA_W-1:0] mfh_wr_data,
    output wire mfg_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfg_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfg_wr_row,
    output wire [N_LAYERS*2*`DL_GZ_W+2*`DL_CHAN_C_EXP_W-1:0] mfg_wr_data,
    output wire mfa_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfa_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfa_wr_row,
    output wire [N_LAYERS*2*`DL_A_W+`DL_CHAN_XSHIFT_W-1:0] mfa_wr_data,
    output wire mfb_done_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfb_done_bank,
    output wire [`DL_JOB_W-1:0] mfb_done_job,
    output wire [`DL_SLOT_W-1:0] mfb_done_slot,
    output wire [`DL_LAYERS_W-1:0] mfb_done_layers,
    output wire [`DL_QM_VEC_W-1:0] mfb_done_qm,
    output wire [`DL_LAYER_MASK_W-1:0] mfb_done_tp,
    output wire mfb_done_mode,
    output wire [`DL_CAP_W-1:0] mfb_done_cap,
    output wire [`DL_BLOCK_TILES_W-1:0] mfb_done_ntiles,
    output wire [`DL_PRB_W-1:0] mfb_done_block,
    output wire mfb_done_killed
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam [31:0] N_WORD = N_LAYERS;
  localparam [IDX_W:0] N_COUNT = N_WORD[IDX_W:0];
  localparam GZ_W = `DL_GZ_W;
  localparam HS_W = `DL_HS_W;
  localparam LAMBDA_W = `DL_CHAN_LAMBDA_W;
  localparam A_W = `DL_CHAN_A_W;
  localparam FRAC_W = `DL_CHAN_FRAC_W;
  localparam RCP_IN_W = `DL_CHAN_RCP_IN_W;
  localparam SIGMA2_W = `DL_CHAN_SIGMA2_W;
  localparam BANK_W = `DL_CHAN_BANK_W;
  localparam SLOTS = `DL_NBLOCK_SLOTS;
  localparam COL_SHIFT_W = `DL_CHAN_COL_SHIFT_W;
  localparam SHIFT_W = `DL_CHAN_BLOCK_SHIFT_W;
  localparam C_EXP_W = `DL_CHAN_C_EXP_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam RCP_TAG_W = IDX_W + 3;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] F_IDLE = 2'd0, F_GRAM = 2'd1, F_FINAL = 2'd2, F_WAIT = 2'd3;
  localparam SLOTS_W = `DL_CHAN_SLOTS;
  localparam ARRAY_SUM_W = `DL_CHAN_LANE_W + IDX_W;
  // The factorization's tag is the widest: M_ij, the kind, row and column
  localparam TAG_W = 2 * GZ_W + 2 * IDX_W + 1;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] RK_PIVOT = 2'd0, RK_COEF = 2'd1, RK_POST = 2'd2;

  // Front stage: command, banks in round-robin order
  reg [STATE_W-1:0] f_state_reg;
  reg final_started_reg;
  reg [IDX_W:0] final_row_reg;
  reg [IDX_W:0] final_row_next;
  wire [`DL_SLOT_W-1:0] free_slot;
  wire slots_full;
  wire [BANK_W-1:0] bank_next;
  wire kill_seen;
  wire [`DL_JOB_W-1:0] kill_seen_job;
  wire [SLOTS-1:0] slot_killed;

  // At most three banks are held here, so the next one in order is never ours;
  // it is free once dl_mf has released it. The free flags are registered,
  // because the ready must not depend on an input, and a bank that only we
  // fill cannot turn full behind the copy.
  reg [`DL_CHAN_BANKS-1:0] mfb_free_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mfb_free_reg <= {`DL_CHAN_BANKS{1'b0}};
    end else begin
      mfb_free_reg <= mfb_free;
    end
  end

  assign blk_ready = (f_state_reg == F_IDLE) && !slots_full && mfb_free_reg[bank_next];
  wire accept = blk_valid && blk_ready;

  dl_chan_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .blk_job(blk_job),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .slot_free_valid(slot_free_valid),
      .slot_free_slot(slot_free_slot),
      .mfb_free(mfb_free),
      .mfb_done_valid(mfb_done_valid),
      .mfb_done_slot(mfb_done_slot),
      .mfb_done_job(mfb_done_job),
      .free_slot(free_slot),
      .slots_full(slots_full),
      .bank_next(bank_next),
      .mfb_done_killed(mfb_done_killed),
      .kill_seen(kill_seen),
      .kill_seen_job(kill_seen_job),
      .slot_killed(slot_killed)
  );

  reg [`DL_JOB_W-1:0] f_job_reg;
  reg [`DL_SLOT_W-1:0] f_slot_reg;
  reg [BANK_W-1:0] f_bank_reg;
  reg [`DL_LAYERS_W-1:0] f_layers_reg;
  reg [`DL_QM_VEC_W-1:0] f_qm_reg;
  reg [`DL_LAYER_MASK_W-1:0] f_tp_reg;
  reg f_mode_reg;
  reg [`DL_CAP_W-1:0] f_cap_reg;
  reg [`DL_HENTRY_W-1:0] f_hentry_reg;
  reg [`DL_BLOCK_TILES_W-1:0] f_ntiles_reg;
  reg [`DL_PRB_W-1:0] f_block_reg;

  always @(posedge clk) begin
    if (accept) begin
      f_job_reg <= blk_job;
      f_slot_reg <= free_slot;
      f_bank_reg <= bank_next;
      f_layers_reg <= blk_layers;
      f_qm_reg <= blk_qm;
      f_tp_reg <= blk_tp;
      f_mode_reg <= blk_mode;
      f_cap_reg <= blk_cap;
      f_hentry_reg <= blk_hentry;
      f_ntiles_reg <= blk_ntiles;
      f_block_reg <= blk_block;
    end
  end

  // Front stage: channel load, Gram, block shift and the G store
  wire gram_done;
  wire [COL_SHIFT_W*N-1:0] col_shift;
  wire h_read_done;
  wire hs_valid;
  wire [IDX_W-1:0] hs_layer;
  wire hs_beat;
  wire [`DL_DATA_W/32*2*HS_W-1:0] hs_data;
  reg g_half_reg;
  reg l_half_reg;
  wire g_rd_en;
  wire [IDX_W-1:0] g_rd_row;
  wire [N*2*GZ_W-1:0] g_rd_data;
  wire signed [SHIFT_W-1:0] gshift_reg;
  wire [N*LAMBDA_W-1:0] lambda_reg;
  wire [SIGMA2_W-1:0] sigma2_reg;
  wire gram_req;
  wire gram_two;
  wire gram_grant;
  wire gram_grant_two;
  wire [2*N*HS_W-1:0] gram_a_re;
  wire [2*N*HS_W-1:0] gram_a_im;
  wire [2*N*HS_W-1:0] gram_b_re;
  wire [2*N*HS_W-1:0] gram_b_im;
  wire [2*TAG_W-1:0] gram_tag;
  wire [SLOTS_W*TAG_W-1:0] array_tag;
  wire [SLOTS_W*ARRAY_SUM_W-1:0] array_re;
  wire [SLOTS_W*ARRAY_SUM_W-1:0] array_im;
  wire [SLOTS_W-1:0] gram_back;

  dl_chan_front #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS(N_LAYERS),
      .TAG_W(TAG_W)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .start(accept),
      .blk_layers(blk_layers),
      .blk_streams(blk_streams),
      .blk_qm(blk_qm),
      .blk_hentry(blk_hentry),
      .blk_noise(blk_noise),
      .final_phase(f_state_reg == F_FINAL),
      .final_row_next(final_row_next),
      .final_started_reg(final_started_reg),
      .g_half_reg(g_half_reg),
      .l_half_reg(l_half_reg),
      .chan_h_rd(chan_h_rd),
      .chan_h_entry(chan_h_entry),
      .chan_h_beat(chan_h_beat),
      .chan_h_data(chan_h_data),
      .h_read_done(h_read_done),
      .gram_done(gram_done),
      .col_shift(col_shift),
      .hs_valid(hs_valid),
      .hs_layer(hs_layer),
      .hs_beat(hs_beat),
      .hs_data(hs_data),
      .gram_req(gram_req),
      .gram_two(gram_two),
      .gram_grant(gram_grant),
      .gram_grant_two(gram_grant_two),
      .gram_a_re(gram_a_re),
      .gram_a_im(gram_a_im),
      .gram_b_re(gram_b_re),
      .gram_b_im(gram_b_im),
      .gram_tag(gram_tag),
      .gram_back(gram_back),
      .array_tag(array_tag),
      .array_re(array_re),
      .array_im(array_im),
      .g_rd_en(g_rd_en),
      .g_rd_row(g_rd_row),
      .g_rd_data(g_rd_data),
      .gshift(gshift_reg),
      .lambda(lambda_reg),
      .sigma2(sigma2_reg)
  );

  assign hdone_valid  = h_read_done;
  assign hdone_entry  = f_hentry_reg;
  assign mfh_wr_valid = hs_valid;
  assign mfh_wr_bank  = f_bank_reg;
  assign mfh_wr_row   = hs_layer;
  assign mfh_wr_beat  = hs_beat;
  assign mfh_wr_data  = hs_data;


  // Stage hand-over
  //
  // The factor stage hands its block on once the factors are done. A is then
  // formed on the factor stage's A array while the result stage takes it and
  // the next block is already being factored.
  reg  l_busy_reg;
  reg  l_start_reg;
  reg  p_start_reg;
  wire coef_done;
  wire ldl_factored;
  wire post_busy;
  wire to_factor = (f_state_reg == F_WAIT) && !l_busy_reg;
  wire l_finished = l_busy_reg && !l_start_reg && ldl_factored && coef_done;
  wire to_post = l_finished && !post_busy && !p_start_reg;

  // dl_chan_front keeps a copy of the row counter, loaded from the same next
  // value
  always @(*) begin
    final_row_next = final_row_reg;
    if (f_state_reg == F_GRAM) begin
      final_row_next = {(IDX_W + 1) {1'b0}};
    end else if ((f_state_reg == F_FINAL) && (final_row_reg != N_COUNT) && final_started_reg) begin
      final_row_next = final_row_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      f_state_reg <= F_IDLE;
      final_row_reg <= {(IDX_W + 1) {1'b0}};
      final_started_reg <= 1'b0;
      l_busy_reg <= 1'b0;
      l_start_reg <= 1'b0;
      p_start_reg <= 1'b0;
      g_half_reg <= 1'b0;
      l_half_reg <= 1'b0;
    end else begin
      final_row_reg <= final_row_next;
      l_start_reg   <= to_factor;
      p_start_reg   <= to_post;
      case (f_state_reg)
        F_IDLE: begin
          if (accept) begin
            f_state_reg <= F_GRAM;
          end
        end
        F_GRAM: begin
          final_started_reg <= 1'b0;
          if (gram_done) begin
            f_state_reg <= F_FINAL;
          end
        end
        F_FINAL: begin
          final_started_reg <= 1'b1;
          if (final_row_reg == N_COUNT) begin
            f_state_reg <= F_WAIT;
          end
        end
        default: begin
          if (to_factor) begin
            f_state_reg <= F_IDLE;
          end
        end
      endcase
      if (to_factor) begin
        l_busy_reg <= 1'b1;
        g_half_reg <= !g_half_reg;
        l_half_reg <= g_half_reg;
      end else if (to_post) begin
        l_busy_reg <= 1'b0;
      end
    end
  end

  // Factor stage copies
  reg [N*LAMBDA_W-1:0] l_lambda_reg;
  reg [SIGMA2_W-1:0] l_sigma2_reg;
  reg signed [SHIFT_W-1:0] l_gshift_reg;
  reg [COL_SHIFT_W*N-1:0] l_col_shift_reg;
  reg [`DL_JOB_W-1:0] l_job_reg;
  reg [`DL_SLOT_W-1:0] l_slot_reg;
  reg [BANK_W-1:0] l_bank_reg;
  reg [`DL_LAYERS_W-1:0] l_layers_reg;
  reg [`DL_QM_VEC_W-1:0] l_qm_reg;
  reg [`DL_LAYER_MASK_W-1:0] l_tp_reg;
  reg l_mode_reg;
  reg [`DL_CAP_W-1:0] l_cap_reg;
  reg [`DL_BLOCK_TILES_W-1:0] l_ntiles_reg;
  reg [`DL_PRB_W-1:0] l_block_reg;

  always @(posedge clk) begin
    if (to_factor) begin
      l_lambda_reg <= lambda_reg;
      l_sigma2_reg <= sigma2_reg;
      l_gshift_reg <= gshift_reg;
      l_col_shift_reg <= col_shift;
      l_job_reg <= f_job_reg;
      l_slot_reg <= f_slot_reg;
      l_bank_reg <= f_bank_reg;
      l_layers_reg <= f_layers_reg;
      l_qm_reg <= f_qm_reg;
      l_tp_reg <= f_tp_reg;
      l_mode_reg <= f_mode_reg;
      l_cap_reg <= f_cap_reg;
      l_ntiles_reg <= f_ntiles_reg;
      l_block_reg <= f_block_reg;
    end
  end

  // Reciprocal unit: pivots first, then the factor stage, then the result stage
  wire ldl_rcp_valid;
  wire [RCP_IN_W-1:0] ldl_rcp_x;
  wire [IDX_W-1:0] ldl_rcp_index;
  wire coef_rcp_valid;
  wire [RCP_IN_W-1:0] coef_rcp_x;
  wire [IDX_W:0] coef_rcp_index;
  wire post_rcp_valid;
  wire [RCP_IN_W-1:0] post_rcp_x;
  wire [IDX_W:0] post_rcp_index;
  wire coef_grant = coef_rcp_valid && !ldl_rcp_valid;
  wire post_grant = post_rcp_valid && !ldl_rcp_valid && !coef_rcp_valid;
  wire rcp_out_valid;
  wire [M_W-1:0] rcp_out_m;
  wire [E_W-1:0] rcp_out_e;
  wire [RCP_TAG_W-1:0] rcp_out_tag;
  reg [RCP_IN_W-1:0] rcp_in_x;
  reg [RCP_TAG_W-1:0] rcp_in_tag;

  always @(*) begin
    if (ldl_rcp_valid) begin
      rcp_in_x   = ldl_rcp_x;
      rcp_in_tag = {RK_PIVOT, 1'b0, ldl_rcp_index};
    end else if (coef_rcp_valid) begin
      rcp_in_x   = coef_rcp_x;
      rcp_in_tag = {RK_COEF, coef_rcp_index};
    end else begin
      rcp_in_x   = post_rcp_x;
      rcp_in_tag = {RK_POST, post_rcp_index};
    end
  end

  dl_recip #(
      .IN_W (RCP_IN_W),
      .TAG_W(RCP_TAG_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ldl_rcp_valid || coef_grant || post_grant),
      .in_x(rcp_in_x),
      .in_tag(rcp_in_tag),
      .out_valid(rcp_out_valid),
      .out_m(rcp_out_m),
      .out_e(rcp_out_e),
      .out_tag(rcp_out_tag)
  );

  wire [KIND_W-1:0] rcp_out_kind = rcp_out_tag[RCP_TAG_W-1:IDX_W+1];

  // Factorization and the MAC array
  wire m_valid;
  wire [IDX_W-1:0] m_row;
  wire [N-1:0] dropped;
  wire [FRAC_W-1:0] a_frac;
  wire a_hold;
  wire a_valid;
  wire [IDX_W-1:0] a_row;
  wire [N*2*A_W-1:0] a_data;

  dl_chan_factor #(
      .N_LAYERS(N_LAYERS),
      .CHAN_MACS(CHAN_MACS),
      .TAG_W(TAG_W)
  ) u_factor (
      .clk(clk),
      .rst_n(rst_n),
      .start(l_start_reg),
      .layers(l_layers_reg),
      .m_valid(m_valid),
      .m_row(m_row),
      .m_data(g_rd_data),
      .lambda(l_lambda_reg),
      .rcp_req_valid(ldl_rcp_valid),
      .rcp_req_x(ldl_rcp_x),
      .rcp_req_index(ldl_rcp_index),
      .rcp_valid(rcp_out_valid && (rcp_out_kind == RK_PIVOT)),
      .rcp_index(rcp_out_tag[IDX_W-1:0]),
      .rcp_m(rcp_out_m),
      .rcp_e(rcp_out_e),
      .factored(ldl_factored),
      .dropped(dropped),
      .a_frac(a_frac),
      .a_start(p_start_reg),
      .a_hold(a_hold),
      .a_valid(a_valid),
      .a_row(a_row),
      .a_data(a_data),
      .gram_req(gram_req),
      .gram_two(gram_two),
      .gram_grant(gram_grant),
      .gram_grant_two(gram_grant_two),
      .gram_a_re(gram_a_re),
      .gram_a_im(gram_a_im),
      .gram_b_re(gram_b_re),
      .gram_b_im(gram_b_im),
      .gram_tag(gram_tag),
      .gram_back(gram_back),
      .array_tag(array_tag),
      .array_re(array_re),
      .array_im(array_im)
  );

  wire [N*C_EXP_W-1:0] c_exp;
  wire [N*(GZ_W-1)-1:0] gpp;
  wire [M_W+E_W-1:0] inv_sigma2;

  dl_chan_coef #(
      .N_LAYERS(N_LAYERS)
  ) u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .start(l_start_reg),
      .layers(l_layers_reg),
      .qm(l_qm_reg),
      .g_rd_en(g_rd_en),
      .g_rd_row(g_rd_row),
      .g_rd_data(g_rd_data),
      .m_valid(m_valid),
      .m_row(m_row),
      .col_shift(l_col_shift_reg),
      .gshift(l_gshift_reg),
      .sigma2(l_sigma2_reg),
      .slot(l_slot_reg),
      .bank(l_bank_reg),
      .rcp_req_valid(coef_rcp_valid),
      .rcp_req_x(coef_rcp_x),
      .rcp_req_index(coef_rcp_index),
      .rcp_grant(coef_grant),
      .rcp_valid(rcp_out_valid && (rcp_out_kind == RK_COEF)),
      .rcp_index(rcp_out_tag[IDX_W:0]),
      .rcp_m(rcp_out_m),
      .rcp_e(rcp_out_e),
      .mfg_wr_valid(mfg_wr_valid),
      .mfg_wr_bank(mfg_wr_bank),
      .mfg_wr_row(mfg_wr_row),
      .mfg_wr_data(mfg_wr_data),
      .lcf_valid(lcf_valid),
      .lcf_slot(lcf_slot),
      .lcf_col(lcf_col),
      .lcf_gcol(lcf_gcol),
      .lcf_rcp_m(lcf_rcp_m),
      .lcf_rcp_e(lcf_rcp_e),
      .c_exp(c_exp),
      .gpp(gpp),
      .inv_sigma2(inv_sigma2),
      .done(coef_done)
  );

  // Result stage
  dl_chan_result #(
      .N_LAYERS(N_LAYERS)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .load(to_post),
      .start(p_start_reg),
      .job(l_job_reg),
      .slot(l_slot_reg),
      .bank(l_bank_reg),
      .layers(l_layers_reg),
      .qm(l_qm_reg),
      .tp(l_tp_reg),
      .mode(l_mode_reg),
      .cap(l_cap_reg),
      .ntiles(l_ntiles_reg),
      .block(l_block_reg),
      .lambda(l_lambda_reg),
      .dropped(dropped),
      .a_frac(a_frac),
      .c_exp(c_exp),
      .gpp(gpp),
      .inv_sigma2(inv_sigma2),
      .a_valid(a_valid),
      .a_row(a_row),
      .a_data(a_data),
      .a_hold(a_hold),
      .busy(post_busy),
      .rcp_req_valid(post_rcp_valid),
      .rcp_req_x(post_rcp_x),
      .rcp_req_index(post_rcp_index),
      .rcp_grant(post_grant),
      .rcp_valid(rcp_out_valid && (rcp_out_kind == RK_POST)),
      .rcp_index(rcp_out_tag[IDX_W:0]),
      .rcp_m(rcp_out_m),
      .rcp_e(rcp_out_e),
      .mfa_wr_valid(mfa_wr_valid),
      .mfa_wr_bank(mfa_wr_bank),
      .mfa_wr_row(mfa_wr_row),
      .mfa_wr_data(mfa_wr_data),
      .scf_valid(scf_valid),
      .scf_slot(scf_slot),
      .scf_layer(scf_layer),
      .scf_gpp(scf_gpp),
      .scf_inv_mu_m(scf_inv_mu_m),
      .scf_inv_mu_e(scf_inv_mu_e),
      .scf_llr_m(scf_llr_m),
      .scf_llr_e(scf_llr_e),
      .scf_inv_sigma2_m(scf_inv_sigma2_m),
      .scf_inv_sigma2_e(scf_inv_sigma2_e),
      .sinr_valid(sinr_valid),
      .sinr_ready(sinr_ready),
      .sinr_job(sinr_job),
      .sinr_block(sinr_block),
      .sinr_data(sinr_data),
      .mfb_done_valid(mfb_done_valid),
      .mfb_done_bank(mfb_done_bank),
      .mfb_done_job(mfb_done_job),
      .mfb_done_slot(mfb_done_slot),
      .mfb_done_layers(mfb_done_layers),
      .mfb_done_qm(mfb_done_qm),
      .mfb_done_tp(mfb_done_tp),
      .mfb_done_mode(mfb_done_mode),
      .mfb_done_cap(mfb_done_cap),
      .mfb_done_ntiles(mfb_done_ntiles),
      .mfb_done_block(mfb_done_block),
      .slot_killed(slot_killed),
      .kill_seen(kill_seen),
      .kill_seen_job(kill_seen_job),
      .chan_singular_valid(chan_singular_valid),
      .chan_singular_job(chan_singular_job)
  );

endmodule
