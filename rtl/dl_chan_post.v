// Per-layer results of dl_chan after the inverse is known
//
// The stage starts as soon as a block is factored. It takes the rows of A as
// dl_chan_ldl streams them, normalizes each for the dl_mf bank and keeps the
// diagonal. From the diagonal we then form nu and mu, fetch their
// reciprocals, let the layer unit derive the LLR scales and SINR, and send
// the dl_soft broadcast, the SINR record and the singular pulse. The dl_mf
// bank is committed last.
`include "dl_defs.vh"

module dl_chan_post #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_JOB_W-1:0] job,
    input wire [`DL_SLOT_W-1:0] slot,
    input wire [`DL_CHAN_BANK_W-1:0] bank,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [`DL_QM_VEC_W-1:0] qm,
    input wire [`DL_LAYER_MASK_W-1:0] tp,
    input wire mode,
    input wire [`DL_CAP_W-1:0] cap,
    input wire [`DL_BLOCK_TILES_W-1:0] ntiles,
    input wire [`DL_PRB_W-1:0] block,
    input wire [N_LAYERS*`DL_CHAN_LAMBDA_W-1:0] lambda,
    input wire [N_LAYERS-1:0] dropped,
    input wire [`DL_CHAN_FRAC_W-1:0] a_frac,
    input wire a_valid,
    input wire [$clog2(N_LAYERS)-1:0] a_row,
    input wire [N_LAYERS*2*`DL_CHAN_A_W-1:0] a_data,
    output wire a_hold,
    input wire [N_LAYERS*`DL_CHAN_C_EXP_W-1:0] c_exp,
    input wire [N_LAYERS*(`DL_GZ_W-1)-1:0] gpp,
    input wire [`DL_RCP_E_W+`DL_RCP_W-1:0] inv_sigma2,
    output wire busy,

    output wire rcp_req_valid,
    output wire [`DL_CHAN_RCP_IN_W-1:0] rcp_req_x,
    output wire [$clog2(N_LAYERS):0] rcp_req_index,
    input wire rcp_grant,
    input wire rcp_valid,
    input wire [$clog2(N_LAYERS):0] rcp_index,
    input wire [`DL_RCP_W-1:0] rcp_m,
    input wire [`DL_RCP_E_W-1:0] rcp_e,

    output wire mfa_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfa_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfa_wr_row,
    output wire [N_LAYERS*2*`DL_A_W+`DL_CHAN_XSHIFT_W-1:0] mfa_wr_data,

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

    output wire sinr_valid,
    input wire sinr_ready,
    output wire [`DL_JOB_W-1:0] sinr_job,
    output wire [`DL_PRB_W-1:0] sinr_block,
    output wire [`DL_CHAN_SINR_REC_W-1:0] sinr_data,

    output wire singular_valid,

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
    output wire [`DL_PRB_W-1:0] mfb_done_block
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam [31:0] N_WORD = N_LAYERS;
  localparam [IDX_W:0] N_COUNT = N_WORD[IDX_W:0];
  localparam [IDX_W+1:0] N_WIDE = N_WORD[IDX_W+1:0];
  localparam [IDX_W+1:0] N_TWICE = {N_WORD[IDX_W:0], 1'b0};
  localparam LAMBDA_W = `DL_CHAN_LAMBDA_W;
  localparam LAMBDA_FRAC = `DL_CHAN_LAMBDA_FRAC;
  localparam A_W = `DL_CHAN_A_W;
  localparam FRAC_W = `DL_CHAN_FRAC_W;
  localparam RCP_IN_W = `DL_CHAN_RCP_IN_W;
  localparam SHIFT_W = `DL_CHAN_BLOCK_SHIFT_W;
  localparam SINR_W = `DL_SINR_W;
  localparam LAYER_W = `DL_CHAN_LAYER_W;
  localparam INDEX_W = 8;
  localparam NU_PAD_W = 64;
  localparam GZ_W = `DL_GZ_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam SE_W = `DL_SCALE_E_W;
  localparam MU_W = `DL_MU_W;
  localparam [MU_W-1:0] NU_MAX = {MU_W{1'b1}};
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] PS_IDLE = 3'd0, PS_ROWS = 3'd1, PS_NU = 3'd2, PS_RCP = 3'd3, PS_LAYER = 3'd4, PS_OUT = 3'd5,
      PS_COMMIT = 3'd6;

  integer k;
  genvar gi;

  reg [STATE_W-1:0] state_reg;
  wire [IDX_W:0] count = layers[IDX_W:0];

  // nu = clip(rnd(Lambda * A_ll, f + 8 - 24), 1, 2^24 - 1) and mu = 2^24 - nu
  reg [MU_W-1:0] nu_reg[0:N-1];
  reg [MU_W-1:0] mu_reg[0:N-1];
  reg [IDX_W:0] nu_index_reg;
  reg nu_stage_valid_reg;
  reg [IDX_W-1:0] nu_stage_index_reg;
  reg [LAMBDA_W+A_W-1:0] nu_product_reg;
  reg nu_stage_dropped_reg;
  reg nu_stage_used_reg;

  wire nu_go = (state_reg == PS_NU) && (nu_index_reg < N_COUNT);
  wire [IDX_W-1:0] nu_index = nu_index_reg[IDX_W-1:0];
  // Rows of A, kept only for the diagonal
  reg [A_W-1:0] a_diag_reg[0:N-1];
  reg [IDX_W:0] a_rows_reg;
  wire a_take = (state_reg == PS_ROWS) && a_valid;

  always @(posedge clk) begin
    if (a_take) begin
      a_diag_reg[a_row] <= a_data[a_row*2*A_W+:A_W];
    end
  end

  assign a_hold = state_reg != PS_ROWS;

  wire [A_W-1:0] a_diag = a_diag_reg[nu_index];
  wire signed [SHIFT_W-1:0] nu_shift = $signed({{(SHIFT_W - FRAC_W) {1'b0}}, a_frac}) + LAMBDA_FRAC - MU_W;
  wire nu_negative = nu_product_reg[LAMBDA_W+A_W-1];
  reg [LAMBDA_W+A_W+NU_PAD_W-1:0] nu_wide;

  always @(*) begin
    if (nu_shift <= 0) begin
      nu_wide = {{NU_PAD_W{1'b0}}, nu_product_reg} << (-nu_shift);
    end else begin
      nu_wide = ({{NU_PAD_W{1'b0}}, nu_product_reg} + ({{(LAMBDA_W + A_W + NU_PAD_W - 1) {1'b0}}, 1'b1} << (nu_shift - 1))) >>
          nu_shift;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nu_stage_valid_reg <= 1'b0;
    end else begin
      nu_stage_valid_reg <= nu_go;
    end
    nu_stage_index_reg <= nu_index;
    nu_product_reg <= $signed({1'b0, lambda[nu_index*LAMBDA_W+:LAMBDA_W]}) * $signed(a_diag);
    nu_stage_dropped_reg <= dropped[nu_index];
    nu_stage_used_reg <= nu_index_reg < count;
    if (nu_stage_valid_reg) begin
      if (!nu_stage_used_reg) begin
        nu_reg[nu_stage_index_reg] <= {MU_W{1'b0}};
        mu_reg[nu_stage_index_reg] <= {MU_W{1'b0}};
      end else if (nu_stage_dropped_reg ||
                   (!nu_negative && (nu_wide >= {{(LAMBDA_W + A_W + 40) {1'b0}}, NU_MAX}))) begin
        nu_reg[nu_stage_index_reg] <= NU_MAX;
        mu_reg[nu_stage_index_reg] <= {{(MU_W - 1) {1'b0}}, 1'b1};
      end else if (nu_negative || (nu_wide == {(LAMBDA_W + A_W + 64) {1'b0}})) begin
        nu_reg[nu_stage_index_reg] <= {{(MU_W - 1) {1'b0}}, 1'b1};
        mu_reg[nu_stage_index_reg] <= NU_MAX;
      end else begin
        nu_reg[nu_stage_index_reg] <= nu_wide[MU_W-1:0];
        mu_reg[nu_stage_index_reg] <= -nu_wide[MU_W-1:0];
      end
    end
  end

  // Reciprocals of mu and nu; index N + l stands for nu of layer l
  reg [IDX_W+1:0] request_reg;
  reg [IDX_W+1:0] returned_reg;
  wire request_pending = (state_reg == PS_RCP) && (request_reg < N_TWICE);
  wire request_nu = request_reg >= N_WIDE;
  // Only the layer index bits of the request count are used
  wire [IDX_W+1:0] request_layer_wide = request_nu ? request_reg - N_WIDE : request_reg;
  wire [IDX_W-1:0] request_layer = request_layer_wide[IDX_W-1:0];

  assign rcp_req_valid = request_pending;
  assign rcp_req_x = {{(RCP_IN_W - MU_W) {1'b0}}, request_nu ? nu_reg[request_layer] : mu_reg[request_layer]};
  assign rcp_req_index = {request_nu, request_layer};

  reg [M_W+E_W-1:0] inv_mu_reg[0:N-1];
  reg [M_W+E_W-1:0] nu_rcp_reg[0:N-1];

  always @(posedge clk) begin
    if (rcp_valid) begin
      if (rcp_index[IDX_W]) begin
        nu_rcp_reg[rcp_index[IDX_W-1:0]] <= {rcp_e, rcp_m};
      end else begin
        inv_mu_reg[rcp_index[IDX_W-1:0]] <= {rcp_e, rcp_m};
      end
    end
  end

  // Layer unit
  wire [N*MU_W-1:0] mu_flat;
  wire [N*MU_W-1:0] nu_flat;
  wire [N*(M_W+E_W)-1:0] nu_rcp_flat;
  wire [N*(M_W+SE_W)-1:0] llr_scale;
  wire [N*SINR_W-1:0] sinr_values;
  wire layer_done;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_flat
      assign mu_flat[gi*MU_W+:MU_W] = mu_reg[gi];
      assign nu_flat[gi*MU_W+:MU_W] = nu_reg[gi];
      assign nu_rcp_flat[gi*(M_W+E_W)+:M_W+E_W] = nu_rcp_reg[gi];
    end
  endgenerate

  dl_chan_layer #(
      .N_LAYERS(N_LAYERS)
  ) u_layer (
      .clk(clk),
      .rst_n(rst_n),
      .start((state_reg == PS_RCP) && (returned_reg == N_TWICE)),
      .layers(layers),
      .qm(qm),
      .a_frac(a_frac),
      .a_valid(a_take),
      .a_row(a_row),
      .a_data(a_data),
      .c_exp(c_exp),
      .mu_flat(mu_flat),
      .nu_flat(nu_flat),
      .nu_rcp_flat(nu_rcp_flat),
      .llr_scale(llr_scale),
      .sinr(sinr_values),
      .row_valid(mfa_wr_valid),
      .row_index(mfa_wr_row),
      .row_data(mfa_wr_data),
      .done(layer_done)
  );

  assign mfa_wr_bank = bank;

  // dl_soft broadcast, SINR record and singular pulse
  reg [IDX_W:0] out_index_reg;
  reg sinr_sent_reg;
  wire out_scf = (state_reg == PS_OUT) && (out_index_reg < N_COUNT);
  wire [IDX_W-1:0] out_layer = out_index_reg[IDX_W-1:0];
  wire [INDEX_W-1:0] out_index_wide = {{(INDEX_W - 1 - IDX_W) {1'b0}}, out_index_reg};
  reg scf_valid_reg;
  reg [LAYER_W-1:0] scf_layer_reg;
  reg [M_W+E_W-1:0] scf_inv_mu_reg;
  reg [M_W+SE_W-1:0] scf_llr_scale_reg;
  reg [GZ_W-2:0] scf_gpp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scf_valid_reg <= 1'b0;
    end else begin
      scf_valid_reg <= out_scf;
    end
    scf_layer_reg <= out_index_wide[LAYER_W-1:0];
    scf_inv_mu_reg <= (out_index_reg < count) ? inv_mu_reg[out_layer] : {(M_W + E_W) {1'b0}};
    scf_llr_scale_reg <= llr_scale[out_layer*(M_W+SE_W)+:M_W+SE_W];
    scf_gpp_reg <= gpp[out_layer*(GZ_W-1)+:GZ_W-1];
  end

  assign scf_valid = scf_valid_reg;
  assign scf_slot = slot;
  assign scf_layer = scf_layer_reg;
  assign scf_gpp = scf_gpp_reg;
  assign scf_inv_mu_m = scf_inv_mu_reg[M_W-1:0];
  assign scf_inv_mu_e = scf_inv_mu_reg[M_W+E_W-1:M_W];
  assign scf_llr_m = scf_llr_scale_reg[M_W-1:0];
  assign scf_llr_e = scf_llr_scale_reg[M_W+SE_W-1:M_W];
  assign scf_inv_sigma2_m = inv_sigma2[M_W-1:0];
  assign scf_inv_sigma2_e = inv_sigma2[M_W+E_W-1:M_W];

  reg [`DL_CHAN_SINR_REC_W-1:0] sinr_data_next;
  always @(*) begin
    sinr_data_next = {`DL_CHAN_SINR_REC_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      sinr_data_next[SINR_W*k+:SINR_W] = sinr_values[SINR_W*k+:SINR_W];
    end
  end

  assign sinr_valid = (state_reg == PS_OUT) && !sinr_sent_reg;
  assign sinr_job   = job;
  assign sinr_block = block;
  assign sinr_data  = sinr_data_next;

  reg [N-1:0] used_mask;
  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      used_mask[k] = k < count;
    end
  end

  reg singular_valid_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      singular_valid_reg <= 1'b0;
    end else begin
      singular_valid_reg <= (state_reg == PS_LAYER) && layer_done && (|(dropped & used_mask));
    end
  end

  assign singular_valid = singular_valid_reg;

  // Sequencing
  reg commit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= PS_IDLE;
      nu_index_reg <= {(IDX_W + 1) {1'b0}};
      a_rows_reg <= {(IDX_W + 1) {1'b0}};
      request_reg <= {(IDX_W + 2) {1'b0}};
      returned_reg <= {(IDX_W + 2) {1'b0}};
      out_index_reg <= {(IDX_W + 1) {1'b0}};
      sinr_sent_reg <= 1'b0;
      commit_reg <= 1'b0;
    end else begin
      commit_reg <= 1'b0;
      case (state_reg)
        PS_IDLE: begin
          a_rows_reg <= {(IDX_W + 1) {1'b0}};
          if (start) begin
            state_reg <= PS_ROWS;
          end
        end
        PS_ROWS: begin
          nu_index_reg <= {(IDX_W + 1) {1'b0}};
          if (a_valid) begin
            a_rows_reg <= a_rows_reg + 1'b1;
          end
          if (a_rows_reg == N_COUNT) begin
            state_reg <= PS_NU;
          end
        end
        PS_NU: begin
          request_reg  <= {(IDX_W + 2) {1'b0}};
          returned_reg <= {(IDX_W + 2) {1'b0}};
          if (nu_index_reg == N_COUNT) begin
            if (!nu_stage_valid_reg) begin
              state_reg <= PS_RCP;
            end
          end else begin
            nu_index_reg <= nu_index_reg + 1'b1;
          end
        end
        PS_RCP: begin
          if (request_pending && rcp_grant) begin
            request_reg <= request_reg + 1'b1;
          end
          if (rcp_valid) begin
            returned_reg <= returned_reg + 1'b1;
          end
          if (returned_reg == N_TWICE) begin
            state_reg <= PS_LAYER;
          end
        end
        PS_LAYER: begin
          out_index_reg <= {(IDX_W + 1) {1'b0}};
          sinr_sent_reg <= 1'b0;
          if (layer_done) begin
            state_reg <= PS_OUT;
          end
        end
        PS_OUT: begin
          if (out_index_reg < N_COUNT) begin
            out_index_reg <= out_index_reg + 1'b1;
          end
          if (sinr_valid && sinr_ready) begin
            sinr_sent_reg <= 1'b1;
          end
          if ((out_index_reg == N_COUNT) && sinr_sent_reg && !scf_valid_reg) begin
            state_reg  <= PS_COMMIT;
            commit_reg <= 1'b1;
          end
        end
        default: begin
          state_reg <= PS_IDLE;
        end
      endcase
    end
  end

  assign busy = state_reg != PS_IDLE;

  assign mfb_done_valid = commit_reg;
  assign mfb_done_bank = bank;
  assign mfb_done_job = job;
  assign mfb_done_slot = slot;
  assign mfb_done_layers = layers;
  assign mfb_done_qm = qm;
  assign mfb_done_tp = tp;
  assign mfb_done_mode = mode;
  assign mfb_done_cap = cap;
  assign mfb_done_ntiles = ntiles;
  assign mfb_done_block = block;

endmodule
