// Result stage of dl_chan
//
// The result stage keeps its own copy of the block's values, takes the rows
// of A from the factor stage and runs dl_chan_post, which forms the layer
// values, writes the dl_mf bank and the SINR record and commits the bank. It
// reports a singular block unless its job was killed.
`include "dl_defs.vh"

module dl_chan_result #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire load,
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
    input wire [N_LAYERS*`DL_CHAN_C_EXP_W-1:0] c_exp,
    input wire [N_LAYERS*(`DL_GZ_W-1)-1:0] gpp,
    input wire [`DL_RCP_W+`DL_RCP_E_W-1:0] inv_sigma2,

    input wire a_valid,
    input wire [$clog2(N_LAYERS)-1:0] a_row,
    input wire [N_LAYERS*2*`DL_CHAN_A_W-1:0] a_data,
    output wire a_hold,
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

    input wire [`DL_NBLOCK_SLOTS-1:0] slot_killed,
    input wire kill_seen,
    input wire [`DL_JOB_W-1:0] kill_seen_job,
    output wire chan_singular_valid,
    output wire [`DL_JOB_W-1:0] chan_singular_job
);

  localparam N = N_LAYERS;
  localparam GZ_W = `DL_GZ_W;
  localparam LAMBDA_W = `DL_CHAN_LAMBDA_W;
  localparam FRAC_W = `DL_CHAN_FRAC_W;
  localparam BANK_W = `DL_CHAN_BANK_W;
  localparam C_EXP_W = `DL_CHAN_C_EXP_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;

  // Result stage copies
  reg [`DL_JOB_W-1:0] p_job_reg;
  reg [`DL_SLOT_W-1:0] p_slot_reg;
  reg [BANK_W-1:0] p_bank_reg;
  reg [`DL_LAYERS_W-1:0] p_layers_reg;
  reg [`DL_QM_VEC_W-1:0] p_qm_reg;
  reg [`DL_LAYER_MASK_W-1:0] p_tp_reg;
  reg p_mode_reg;
  reg [`DL_CAP_W-1:0] p_cap_reg;
  reg [`DL_BLOCK_TILES_W-1:0] p_ntiles_reg;
  reg [`DL_PRB_W-1:0] p_block_reg;
  reg [N*LAMBDA_W-1:0] p_lambda_reg;
  reg [N-1:0] p_dropped_reg;
  reg [FRAC_W-1:0] p_a_frac_reg;
  reg [N*C_EXP_W-1:0] p_c_exp_reg;
  reg [N*(GZ_W-1)-1:0] p_gpp_reg;
  reg [M_W+E_W-1:0] p_inv_sigma2_reg;

  always @(posedge clk) begin
    if (load) begin
      p_job_reg <= job;
      p_slot_reg <= slot;
      p_bank_reg <= bank;
      p_layers_reg <= layers;
      p_qm_reg <= qm;
      p_tp_reg <= tp;
      p_mode_reg <= mode;
      p_cap_reg <= cap;
      p_ntiles_reg <= ntiles;
      p_block_reg <= block;
      p_lambda_reg <= lambda;
      p_dropped_reg <= dropped;
      p_a_frac_reg <= a_frac;
      p_c_exp_reg <= c_exp;
      p_gpp_reg <= gpp;
      p_inv_sigma2_reg <= inv_sigma2;
    end
  end

  wire post_singular_valid;

  dl_chan_post #(
      .N_LAYERS(N_LAYERS)
  ) u_post (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .job(p_job_reg),
      .slot(p_slot_reg),
      .bank(p_bank_reg),
      .layers(p_layers_reg),
      .qm(p_qm_reg),
      .tp(p_tp_reg),
      .mode(p_mode_reg),
      .cap(p_cap_reg),
      .ntiles(p_ntiles_reg),
      .block(p_block_reg),
      .lambda(p_lambda_reg),
      .dropped(p_dropped_reg),
      .a_frac(p_a_frac_reg),
      .a_valid(a_valid),
      .a_row(a_row),
      .a_data(a_data),
      .a_hold(a_hold),
      .c_exp(p_c_exp_reg),
      .gpp(p_gpp_reg),
      .inv_sigma2(p_inv_sigma2_reg),
      .busy(busy),
      .rcp_req_valid(rcp_req_valid),
      .rcp_req_x(rcp_req_x),
      .rcp_req_index(rcp_req_index),
      .rcp_grant(rcp_grant),
      .rcp_valid(rcp_valid),
      .rcp_index(rcp_index),
      .rcp_m(rcp_m),
      .rcp_e(rcp_e),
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
      .singular_valid(post_singular_valid),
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
      .mfb_done_block(mfb_done_block)
  );

  // Singular blocks of a killed job are not reported, because the job number
  // may already belong to the next job by the time the block gets here.
  reg chan_singular_valid_reg;
  reg [`DL_JOB_W-1:0] chan_singular_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chan_singular_valid_reg <= 1'b0;
    end else begin
      chan_singular_valid_reg <= post_singular_valid && !slot_killed[p_slot_reg] &&
          !(kill_seen && (kill_seen_job == p_job_reg));
    end
    chan_singular_job_reg <= p_job_reg;
  end

  assign chan_singular_valid = chan_singular_valid_reg;
  assign chan_singular_job   = chan_singular_job_reg;

endmodule
