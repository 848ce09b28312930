// Per-layer values of dl_chan: LLR scale, SINR and the normalized rows of A
//
// One layer enters per cycle once the bias reciprocals are back. Each row of
// A is scaled by the per-layer exponents of the matched filter, normalized to
// 16 bits with its own row shift and handed to the dl_mf bank.
`include "dl_defs.vh"

module dl_chan_layer #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [`DL_QM_VEC_W-1:0] qm,
    input wire [6:0] a_frac,
    input wire [N_LAYERS*N_LAYERS*2*48-1:0] amat,
    input wire [N_LAYERS*8-1:0] c_exp,
    input wire [N_LAYERS*`DL_MU_W-1:0] mu_flat,
    input wire [N_LAYERS*`DL_MU_W-1:0] nu_flat,
    input wire [N_LAYERS*(`DL_RCP_W+`DL_RCP_E_W)-1:0] nu_rcp_flat,

    output wire [N_LAYERS*(`DL_RCP_W+`DL_SCALE_E_W)-1:0] llr_scale,
    output wire [N_LAYERS*16-1:0] sinr,
    output wire row_valid,
    output wire [$clog2(N_LAYERS)-1:0] row_index,
    output wire [N_LAYERS*2*`DL_A_W+8-1:0] row_data,
    output wire done
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam [31:0] N_WORD = N_LAYERS;
  localparam [IDX_W:0] N_COUNT = N_WORD[IDX_W:0];
  localparam A_W = 48;
  localparam B_W = 80;
  localparam MU_W = `DL_MU_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam SE_W = `DL_SCALE_E_W;
  localparam RCP_W = M_W + E_W;
  localparam SCALE_W = M_W + SE_W;
  localparam ROW_W = N * 2 * A_W;
  localparam OUT_W = `DL_A_W;
  localparam [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};

  function automatic [6:0] bit_length;
    input [B_W-1:0] value;
    integer b;
    begin
      bit_length = 7'd0;
      for (b = 0; b < B_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[6:0] + 1'b1;
        end
      end
    end
  endfunction

  function automatic [19:0] column_power;
    input [1:0] qm_code;
    begin
      case (qm_code)
        `DL_QM_QPSK: column_power = 20'd524288;
        `DL_QM_16QAM: column_power = 20'd104858;
        `DL_QM_64QAM: column_power = 20'd24966;
        default: column_power = 20'd6168;
      endcase
    end
  endfunction

  reg [`DL_LAYERS_W-1:0] layers_reg;
  reg [IDX_W:0] index_reg;
  reg busy_reg;
  reg done_reg;

  wire go = busy_reg && (index_reg < N_COUNT);
  wire [IDX_W-1:0] index = index_reg[IDX_W-1:0];
  wire used = index_reg < layers_reg[IDX_W:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      index_reg  <= {(IDX_W + 1) {1'b0}};
      layers_reg <= 5'd0;
    end else if (start) begin
      busy_reg   <= 1'b1;
      index_reg  <= {(IDX_W + 1) {1'b0}};
      layers_reg <= layers;
    end else if (go) begin
      index_reg <= index_reg + 1'b1;
    end else if (busy_reg && done_reg) begin
      busy_reg <= 1'b0;
    end
  end

  // Stage 1 inputs
  wire [MU_W-1:0] mu = mu_flat[index*MU_W+:MU_W];
  wire [MU_W-1:0] nu = nu_flat[index*MU_W+:MU_W];
  wire [RCP_W-1:0] nu_rcp = nu_rcp_flat[index*RCP_W+:RCP_W];
  wire [M_W-1:0] nu_m = nu_rcp[M_W-1:0];
  wire [E_W-1:0] nu_e = nu_rcp[M_W+:E_W];

  // log2 of mu and nu in units of 2^-12
  wire [6:0] mu_length = bit_length({{(B_W - MU_W) {1'b0}}, mu});
  wire [6:0] nu_length = bit_length({{(B_W - MU_W) {1'b0}}, nu});
  // The table index is the eight bits below the leading one
  wire [MU_W+7:0] mu_shifted = {mu, 8'd0} >> (mu_length - 1'b1);
  wire [MU_W+7:0] nu_shifted = {nu, 8'd0} >> (nu_length - 1'b1);
  wire [11:0] mu_table;
  wire [11:0] nu_table;

  dl_chan_log2 u_log2_mu (
      .index(mu_shifted[7:0]),
      .value(mu_table)
  );

  dl_chan_log2 u_log2_nu (
      .index(nu_shifted[7:0]),
      .value(nu_table)
  );

  wire [18:0] mu_log = {mu_length[6:0] - 1'b1, 12'd0} + {7'd0, mu_table};
  wire [18:0] nu_log = {nu_length[6:0] - 1'b1, 12'd0} + {7'd0, nu_table};

  // Row of A scaled by 2^k_m
  // The row is picked whole with a plain index times the row width, which
  // Yosys maps onto a mux tree rather than a shifter over all of amat.
  wire [ROW_W-1:0] a_row = amat[index*ROW_W+:ROW_W];
  reg [B_W-1:0] b_re[0:N-1];
  reg [B_W-1:0] b_im[0:N-1];
  integer m;

  always @(*) begin
    for (m = 0; m < N; m = m + 1) begin
      if (m < layers_reg) begin
        b_re[m] = {{(B_W - A_W) {a_row[m*2*A_W+A_W-1]}}, a_row[m*2*A_W+:A_W]} << c_exp[m*8+:8];
        b_im[m] = {{(B_W - A_W) {a_row[m*2*A_W+2*A_W-1]}}, a_row[m*2*A_W+A_W+:A_W]} << c_exp[m*8+:8];
      end else begin
        b_re[m] = {B_W{1'b0}};
        b_im[m] = {B_W{1'b0}};
      end
    end
  end

  // Stage 1
  reg s1_valid_reg;
  reg s1_used_reg;
  reg [IDX_W-1:0] s1_index_reg;
  reg [MU_W+M_W-1:0] s1_product_reg;
  reg [19:0] s1_power_reg;
  reg [E_W-1:0] s1_e_reg;
  reg [19:0] s1_log_diff_reg;
  reg [N*B_W-1:0] s1_b_re_reg;
  reg [N*B_W-1:0] s1_b_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= go;
    end
    s1_used_reg <= used;
    s1_index_reg <= index;
    s1_product_reg <= mu * nu_m;
    s1_power_reg <= column_power(qm[index*2+:2]);
    s1_e_reg <= nu_e;
    s1_log_diff_reg <= {1'b0, mu_log} - {1'b0, nu_log};
    for (m = 0; m < N; m = m + 1) begin
      s1_b_re_reg[m*B_W+:B_W] <= b_re[m];
      s1_b_im_reg[m*B_W+:B_W] <= b_im[m];
    end
  end

  // Stage 2
  // The bit length of the largest magnitude is that of the OR of all
  // magnitudes, which avoids a chain of wide compares.
  reg [B_W-1:0] peak_bits;
  reg [B_W-1:0] magnitude;

  always @(*) begin
    peak_bits = {B_W{1'b0}};
    for (m = 0; m < N; m = m + 1) begin
      magnitude = s1_b_re_reg[m*B_W+B_W-1] ? -s1_b_re_reg[m*B_W+:B_W] : s1_b_re_reg[m*B_W+:B_W];
      peak_bits = peak_bits | magnitude;
      magnitude = s1_b_im_reg[m*B_W+B_W-1] ? -s1_b_im_reg[m*B_W+:B_W] : s1_b_im_reg[m*B_W+:B_W];
      peak_bits = peak_bits | magnitude;
    end
  end

  wire [6:0] peak_length = bit_length(peak_bits);
  reg s2_valid_reg;
  reg s2_used_reg;
  reg [IDX_W-1:0] s2_index_reg;
  reg [MU_W+M_W+19:0] s2_product_reg;
  reg [E_W-1:0] s2_e_reg;
  reg [35:0] s2_db_reg;
  reg [N*B_W-1:0] s2_b_re_reg;
  reg [N*B_W-1:0] s2_b_im_reg;
  reg signed [7:0] s2_row_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
    s2_used_reg <= s1_used_reg;
    s2_index_reg <= s1_index_reg;
    s2_product_reg <= s1_product_reg * s1_power_reg;
    s2_e_reg <= s1_e_reg;
    s2_db_reg <= $signed({{16{s1_log_diff_reg[19]}}, s1_log_diff_reg}) * 36'sd12330;
    s2_b_re_reg <= s1_b_re_reg;
    s2_b_im_reg <= s1_b_im_reg;
    s2_row_shift_reg <= $signed({1'b0, peak_length}) - 8'sd15;
  end

  // Stage 3
  function automatic [OUT_W-1:0] normalize;
    input [B_W-1:0] value;
    input signed [7:0] shift;
    reg [B_W:0] biased;
    reg [B_W:0] shifted;
    begin
      if (shift <= 0) begin
        shifted = {value[B_W-1], value} << (-shift);
      end else begin
        biased  = {value[B_W-1], value} + ({{B_W{1'b0}}, 1'b1} << (shift - 1)) - {{B_W{1'b0}}, value[B_W-1]};
        shifted = $signed(biased) >>> shift;
      end
      if ($signed(shifted) > $signed({{(B_W + 1 - OUT_W) {1'b0}}, OUT_MAX})) begin
        normalize = OUT_MAX;
      end else if ($signed(shifted) < -$signed({{(B_W + 1 - OUT_W) {1'b0}}, OUT_MAX})) begin
        normalize = -OUT_MAX;
      end else begin
        normalize = shifted[OUT_W-1:0];
      end
    end
  endfunction

  wire [6:0] product_length = bit_length({{(B_W - MU_W - M_W - 20) {1'b0}}, s2_product_reg});
  wire [6:0] product_shift = product_length - 7'd16;
  wire [MU_W+M_W+20:0] product_biased = {1'b0, s2_product_reg} +
      ({{(MU_W + M_W + 20) {1'b0}}, 1'b1} << (product_shift - 1'b1));
  // The rounded mantissa is 16 bits plus a carry, the exponent 7 bits and the
  // record the middle 16 bits of the scaled difference
  wire [MU_W+M_W+20:0] product_rounded = product_biased >> product_shift;
  wire [SE_W:0] scale_e = {1'b0, s2_e_reg} + 7'd20 - product_shift;
  wire scale_carry = product_rounded[16];
  wire [35:0] db_biased = s2_db_reg + 36'd32768 - {35'd0, s2_db_reg[35]};

  reg [N*SCALE_W-1:0] llr_scale_reg;
  reg [N*16-1:0] sinr_reg;
  reg row_valid_reg;
  reg [IDX_W-1:0] row_index_reg;
  reg [N*2*OUT_W+8-1:0] row_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      row_valid_reg <= s2_valid_reg;
      done_reg <= s2_valid_reg && (s2_index_reg == {IDX_W{1'b1}});
    end
    row_index_reg <= s2_index_reg;
    for (m = 0; m < N; m = m + 1) begin
      row_data_reg[m*2*OUT_W+:OUT_W] <= s2_used_reg ? normalize(
          s2_b_re_reg[m*B_W+:B_W], s2_row_shift_reg
      ) : {OUT_W{1'b0}};
      row_data_reg[m*2*OUT_W+OUT_W+:OUT_W] <= s2_used_reg ? normalize(
          s2_b_im_reg[m*B_W+:B_W], s2_row_shift_reg
      ) : {OUT_W{1'b0}};
    end
    row_data_reg[N*2*OUT_W+:8] <= s2_used_reg ? $signed({1'b0, a_frac}) - s2_row_shift_reg : 8'd0;
  end

  // LLR scale and SINR, one enable per layer
  wire [SCALE_W-1:0] scale_value = !s2_used_reg ? {SCALE_W{1'b0}} : scale_carry ?
      {scale_e[SE_W-1:0] - 1'b1, 1'b1, {(M_W - 1) {1'b0}}} :
      {scale_e[SE_W-1:0], product_rounded[M_W-1:0]};
  wire [15:0] sinr_value = s2_used_reg ? db_biased[31:16] : 16'd0;
  genvar layer;

  generate
    for (layer = 0; layer < N; layer = layer + 1) begin : g_layer_write
      always @(posedge clk) begin
        if (s2_valid_reg && (s2_index_reg == layer)) begin
          llr_scale_reg[layer*SCALE_W+:SCALE_W] <= scale_value;
          sinr_reg[layer*16+:16] <= sinr_value;
        end
      end
    end
  endgenerate

  assign llr_scale = llr_scale_reg;
  assign sinr = sinr_reg;
  assign row_valid = row_valid_reg;
  assign row_index = row_index_reg;
  assign row_data = row_data_reg;
  assign done = done_reg;

endmodule
