// G-side outputs of dl_chan while a block is being factored
//
// During the factorization of a block we read its G rows from the G store
// three times: once for the c exponents, the diagonal and the rows of M in
// dl_chan_ldl, once to write them into the dl_mf bank, and once more to
// broadcast the real-decomposed columns of G to dl_las. The reciprocals of
// 2 G_pp and sigma^2 are fetched in the cycles the pivots leave the
// reciprocal unit free.
`include "dl_defs.vh"

module dl_chan_coef #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [`DL_QM_VEC_W-1:0] qm,
    output wire g_rd_en,
    output wire [$clog2(N_LAYERS)-1:0] g_rd_row,
    input wire [N_LAYERS*2*`DL_GZ_W-1:0] g_rd_data,
    output wire m_valid,
    output wire [$clog2(N_LAYERS)-1:0] m_row,
    input wire [`DL_CHAN_COL_SHIFT_W*N_LAYERS-1:0] col_shift,
    input wire signed [`DL_CHAN_BLOCK_SHIFT_W-1:0] gshift,
    input wire [`DL_CHAN_SIGMA2_W-1:0] sigma2,
    input wire [`DL_SLOT_W-1:0] slot,
    input wire [`DL_CHAN_BANK_W-1:0] bank,

    output wire rcp_req_valid,
    output wire [`DL_CHAN_RCP_IN_W-1:0] rcp_req_x,
    output wire [$clog2(N_LAYERS):0] rcp_req_index,
    input wire rcp_grant,
    input wire rcp_valid,
    input wire [$clog2(N_LAYERS):0] rcp_index,
    input wire [`DL_RCP_W-1:0] rcp_m,
    input wire [`DL_RCP_E_W-1:0] rcp_e,

    output wire mfg_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfg_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfg_wr_row,
    output wire [N_LAYERS*2*`DL_GZ_W+2*`DL_CHAN_C_EXP_W-1:0] mfg_wr_data,

    output wire lcf_valid,
    output wire [`DL_SLOT_W-1:0] lcf_slot,
    output wire [`DL_COORD_W-1:0] lcf_col,
    output wire [2*N_LAYERS*`DL_GZ_W-1:0] lcf_gcol,
    output wire [`DL_RCP_W-1:0] lcf_rcp_m,
    output wire [`DL_RCP_E_W-1:0] lcf_rcp_e,

    output wire [N_LAYERS*`DL_CHAN_C_EXP_W-1:0] c_exp,
    output wire [N_LAYERS*(`DL_GZ_W-1)-1:0] gpp,
    output wire [`DL_RCP_E_W+`DL_RCP_W-1:0] inv_sigma2,
    output wire done
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam [31:0] N_WORD = N_LAYERS;
  localparam [IDX_W:0] N_COUNT = N_WORD[IDX_W:0];
  localparam [IDX_W+1:0] N_WIDE = N_WORD[IDX_W+1:0];
  localparam [IDX_W+1:0] N_PLUS_ONE = N_WORD[IDX_W+1:0] + 1'b1;
  localparam [IDX_W+1:0] N_TWICE = {N_WORD[IDX_W:0], 1'b0};
  localparam [31:0] LAST_ROW_WORD = N_LAYERS - 1;
  localparam [IDX_W-1:0] LAST_ROW = LAST_ROW_WORD[IDX_W-1:0];
  localparam GZ_W = `DL_GZ_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam RINV_W = M_W + E_W;
  // G_pp is never negative, so 2 G_pp drops the sign bit
  localparam PIVOT_W = GZ_W - 1;
  localparam PIVOT_PAD_W = `DL_CHAN_RCP_IN_W - PIVOT_W - 1;
  localparam MAG_W = GZ_W + 1;
  localparam QUARTERS = (N + 3) / 4;
  localparam QUARTER_W = MAG_W + 6;
  localparam REACH_W = QUARTER_W + 2;
  localparam WORD_W = 64;
  localparam LENGTH_W = 7;
  localparam PAM_W = 4;
  localparam COLUMN_WIDE_W = 8;
  localparam QM_W = 2;
  localparam C_EXP_W = `DL_CHAN_C_EXP_W;
  localparam SHIFT_W = `DL_CHAN_BLOCK_SHIFT_W;
  localparam COL_SHIFT_W = `DL_CHAN_COL_SHIFT_W;
  // c_exp = max(0, bitlen(reach) - 4), and the matched filter shift is 16 - t_l + s
  localparam [LENGTH_W-1:0] C_EXP_HEAD = 4;
  localparam signed [SHIFT_W-1:0] MF_FRAC = 16;

  integer k;

  function automatic [LENGTH_W-1:0] bit_length;
    input [WORD_W-1:0] value;
    integer b;
    begin
      bit_length = {LENGTH_W{1'b0}};
      for (b = 0; b < WORD_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[LENGTH_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function automatic [PAM_W-1:0] pam_max;
    input [QM_W-1:0] qm_code;
    begin
      case (qm_code)
        `DL_QM_QPSK: pam_max = 1;
        `DL_QM_16QAM: pam_max = 3;
        `DL_QM_64QAM: pam_max = 7;
        default: pam_max = 15;
      endcase
    end
  endfunction

  reg busy_reg;
  reg [IDX_W+1:0] row_reg;
  reg [IDX_W+1:0] request_reg;
  reg [IDX_W+1:0] returned_reg;
  reg [IDX_W+1:0] column_reg;
  reg diag_ready_reg;
  // Layer counts never exceed N_LAYERS
  wire [`DL_LAYERS_W-1:0] layers_all = layers;
  wire [IDX_W:0] count = layers_all[IDX_W:0];

  // G store reads: rows for the exponents, rows for dl_mf, then columns
  wire row_go = busy_reg && (row_reg < N_TWICE);
  wire row_second = row_reg >= N_WIDE;
  // Only the layer index bits of the counts are used
  wire [IDX_W+1:0] row_layer_wide = row_second ? row_reg - N_WIDE : row_reg;
  wire column_go = busy_reg && (returned_reg == N_PLUS_ONE) && (column_reg < N_TWICE) && !row_go;
  wire column_imag = column_reg >= N_WIDE;
  wire [IDX_W+1:0] column_layer_wide = column_imag ? column_reg - N_WIDE : column_reg;
  wire [IDX_W-1:0] column_layer = column_layer_wide[IDX_W-1:0];

  assign g_rd_en  = row_go || column_go;
  assign g_rd_row = row_go ? row_layer_wide[IDX_W-1:0] : column_layer;

  reg rd_valid_reg;
  localparam PASS_W = 2;
  localparam [PASS_W-1:0] PASS_EXP = 2'd0, PASS_MF = 2'd1, PASS_LAS = 2'd2;
  reg [PASS_W-1:0] rd_pass_reg;
  reg [ IDX_W-1:0] rd_row_reg;
  reg [ IDX_W+1:0] rd_column_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= g_rd_en;
    end
    rd_pass_reg <= !row_go ? PASS_LAS : row_second ? PASS_MF : PASS_EXP;
    rd_row_reg <= g_rd_row;
    rd_column_reg <= column_reg;
  end

  wire exp_valid = rd_valid_reg && (rd_pass_reg == PASS_EXP);
  wire mf_valid = rd_valid_reg && (rd_pass_reg == PASS_MF);
  wire las_valid = rd_valid_reg && (rd_pass_reg == PASS_LAS);

  assign m_valid = exp_valid;
  assign m_row   = rd_row_reg;

  // c exponent bitlen(sum_q (|Re G_mq| + |Im G_mq|) * (M_q - 1)) - 4, in
  // three cycles: magnitudes, weighted quarter sums, then the total and its
  // bit length

  // Magnitudes
  reg mag_valid_reg;
  reg [IDX_W-1:0] mag_row_reg;
  reg [N*MAG_W-1:0] mag_reg;
  reg [N*MAG_W-1:0] mag_next;
  reg [GZ_W-1:0] part_re;
  reg [GZ_W-1:0] part_im;

  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      part_re = g_rd_data[k*2*GZ_W+:GZ_W];
      part_im = g_rd_data[k*2*GZ_W+GZ_W+:GZ_W];
      mag_next[k*MAG_W+:MAG_W] = (k < count) ? {1'b0, part_re[GZ_W-1] ? -part_re : part_re} +
          {1'b0, part_im[GZ_W-1] ? -part_im : part_im} : {MAG_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mag_valid_reg <= 1'b0;
    end else begin
      mag_valid_reg <= exp_valid;
    end
    mag_row_reg <= rd_row_reg;
    mag_reg <= mag_next;
  end

  // Weighted quarter sums
  reg quarter_valid_reg;
  reg [IDX_W-1:0] quarter_row_reg;
  reg [QUARTERS*QUARTER_W-1:0] quarter_reg;
  reg [QUARTERS*QUARTER_W-1:0] quarter_next;
  integer q;

  always @(*) begin
    quarter_next = {(QUARTERS * QUARTER_W) {1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      quarter_next[(k/4)*QUARTER_W+:QUARTER_W] = quarter_next[(k/4)*QUARTER_W+:QUARTER_W] +
          mag_reg[k*MAG_W+:MAG_W] * pam_max(qm[2*k+:2]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      quarter_valid_reg <= 1'b0;
    end else begin
      quarter_valid_reg <= mag_valid_reg;
    end
    quarter_row_reg <= mag_row_reg;
    quarter_reg <= quarter_next;
  end

  // Total and exponent
  reg [REACH_W-1:0] reach;

  always @(*) begin
    reach = {REACH_W{1'b0}};
    for (q = 0; q < QUARTERS; q = q + 1) begin
      reach = reach + {{(REACH_W - QUARTER_W) {1'b0}}, quarter_reg[q*QUARTER_W+:QUARTER_W]};
    end
  end

  wire [ LENGTH_W-1:0] reach_length = bit_length({{(WORD_W - REACH_W) {1'b0}}, reach});
  wire [  C_EXP_W-1:0] row_c_exp = (reach_length > C_EXP_HEAD) ? {1'b0, reach_length - C_EXP_HEAD} : {C_EXP_W{1'b0}};
  reg  [N*C_EXP_W-1:0] c_exp_reg;
  genvar layer;

  generate
    for (layer = 0; layer < N; layer = layer + 1) begin : g_c_exp
      always @(posedge clk) begin
        if (quarter_valid_reg && (quarter_row_reg == layer)) begin
          c_exp_reg[layer*C_EXP_W+:C_EXP_W] <= row_c_exp;
        end
      end
    end
  endgenerate

  assign c_exp = c_exp_reg;

  // Row writes to dl_mf, N cycles after the exponent pass, so the row's
  // exponent is always in place
  wire [COL_SHIFT_W-1:0] row_col_shift = col_shift[rd_row_reg*COL_SHIFT_W+:COL_SHIFT_W];
  // Row shifts lie in -128..127
  wire signed [SHIFT_W-1:0] row_c_shift = ({1'b0, rd_row_reg} < count) ? MF_FRAC - $signed(
      {{(SHIFT_W - COL_SHIFT_W) {row_col_shift[COL_SHIFT_W-1]}}, row_col_shift}
  ) + gshift : {SHIFT_W{1'b0}};
  reg g_valid_reg;
  reg [IDX_W-1:0] g_row_reg;
  reg [N*2*GZ_W+2*C_EXP_W-1:0] g_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g_valid_reg <= 1'b0;
    end else begin
      g_valid_reg <= mf_valid;
    end
    g_row_reg  <= rd_row_reg;
    g_data_reg <= {row_c_shift[C_EXP_W-1:0], c_exp_reg[rd_row_reg*C_EXP_W+:C_EXP_W], g_rd_data};
  end

  assign mfg_wr_valid = g_valid_reg;
  assign mfg_wr_bank  = bank;
  assign mfg_wr_row   = g_row_reg;
  assign mfg_wr_data  = g_data_reg;

  // Diagonal, kept for the reciprocals and the result stage
  reg [N*PIVOT_W-1:0] diag_reg;

  generate
    for (layer = 0; layer < N; layer = layer + 1) begin : g_diag
      always @(posedge clk) begin
        if (exp_valid && (rd_row_reg == layer)) begin
          diag_reg[layer*PIVOT_W+:PIVOT_W] <= g_rd_data[layer*2*GZ_W+:PIVOT_W];
        end
      end
    end
  endgenerate

  assign gpp = diag_reg;

  // Reciprocals of 2 G_pp for every layer, then sigma^2
  wire [IDX_W:0] request_index = request_reg[IDX_W:0];
  wire [IDX_W-1:0] request_layer = request_index[IDX_W-1:0];
  wire request_pending = busy_reg && diag_ready_reg && (request_reg <= N_WIDE);
  wire [PIVOT_W-1:0] request_pivot = diag_reg[request_layer*PIVOT_W+:PIVOT_W];

  assign rcp_req_valid = request_pending;
  assign rcp_req_index = request_index;
  assign rcp_req_x = (request_reg == N_WIDE) ? {1'b0, sigma2} : {{PIVOT_PAD_W{1'b0}}, request_pivot, 1'b0};

  reg [N*RINV_W-1:0] rinv_reg;
  reg [  RINV_W-1:0] inv_sigma2_reg;

  always @(posedge clk) begin
    if (rcp_valid && (rcp_index == N_COUNT)) begin
      inv_sigma2_reg <= {rcp_e, rcp_m};
    end
  end

  generate
    for (layer = 0; layer < N; layer = layer + 1) begin : g_rinv
      always @(posedge clk) begin
        if (rcp_valid && (rcp_index == layer)) begin
          rinv_reg[layer*RINV_W+:RINV_W] <= {rcp_e, rcp_m};
        end
      end
    end
  endgenerate

  assign inv_sigma2 = inv_sigma2_reg;

  // Broadcast once every reciprocal is back: column p of G and 1/(2 G_pp)
  // Column l of the complex G is the conjugate of row l
  wire rd_imag = rd_column_reg >= N_WIDE;
  wire [IDX_W-1:0] rd_layer = rd_row_reg;
  wire [COLUMN_WIDE_W-1:0] column_wide = {{(COLUMN_WIDE_W - IDX_W - 2) {1'b0}}, rd_column_reg};
  reg lcf_valid_reg;
  reg [`DL_COORD_W-1:0] lcf_col_reg;
  reg [2*N*GZ_W-1:0] lcf_gcol_reg;
  reg [RINV_W-1:0] lcf_rinv_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lcf_valid_reg <= 1'b0;
    end else begin
      lcf_valid_reg <= las_valid;
    end
    lcf_col_reg  <= column_wide[`DL_COORD_W-1:0];
    lcf_rinv_reg <= rinv_reg[rd_layer*RINV_W+:RINV_W];
    for (k = 0; k < N; k = k + 1) begin
      if (!rd_imag) begin
        lcf_gcol_reg[k*GZ_W+:GZ_W] <= g_rd_data[k*2*GZ_W+:GZ_W];
        lcf_gcol_reg[(N+k)*GZ_W+:GZ_W] <= -g_rd_data[k*2*GZ_W+GZ_W+:GZ_W];
      end else begin
        lcf_gcol_reg[k*GZ_W+:GZ_W] <= g_rd_data[k*2*GZ_W+GZ_W+:GZ_W];
        lcf_gcol_reg[(N+k)*GZ_W+:GZ_W] <= g_rd_data[k*2*GZ_W+:GZ_W];
      end
    end
  end

  assign lcf_valid = lcf_valid_reg;
  assign lcf_slot  = slot;
  assign lcf_col   = lcf_col_reg;
  assign lcf_gcol  = lcf_gcol_reg;
  assign lcf_rcp_m = lcf_rinv_reg[M_W-1:0];
  assign lcf_rcp_e = lcf_rinv_reg[M_W+E_W-1:M_W];

  // Sequencing
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      row_reg <= {(IDX_W + 2) {1'b0}};
      request_reg <= {(IDX_W + 2) {1'b0}};
      returned_reg <= {(IDX_W + 2) {1'b0}};
      column_reg <= {(IDX_W + 2) {1'b0}};
      diag_ready_reg <= 1'b0;
      done_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
      row_reg <= {(IDX_W + 2) {1'b0}};
      request_reg <= {(IDX_W + 2) {1'b0}};
      returned_reg <= {(IDX_W + 2) {1'b0}};
      column_reg <= {(IDX_W + 2) {1'b0}};
      diag_ready_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      if (row_go) begin
        row_reg <= row_reg + 1'b1;
      end
      if (exp_valid && (rd_row_reg == LAST_ROW)) begin
        diag_ready_reg <= 1'b1;
      end
      if (request_pending && rcp_grant) begin
        request_reg <= request_reg + 1'b1;
      end
      if (rcp_valid) begin
        returned_reg <= returned_reg + 1'b1;
      end
      if (column_go) begin
        column_reg <= column_reg + 1'b1;
      end
      if (busy_reg && (column_reg == N_TWICE) && !rd_valid_reg && !lcf_valid_reg && (row_reg == N_TWICE) &&
          !mag_valid_reg && !quarter_valid_reg && !g_valid_reg) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
      end
    end
  end

  assign done = done_reg;

endmodule
