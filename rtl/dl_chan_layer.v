// Per-layer values of dl_chan: LLR scale, SINR and the normalized rows of A
//
// Rows of A are taken as dl_chan_ldl streams them. Each is scaled by the
// per-layer exponents of the matched filter, normalized to 16 bits with its
// own row shift and handed to the dl_mf bank. The LLR scales and SINR values
// follow later, one layer per cycle once the bias reciprocals are back.
`include "dl_defs.vh"

module dl_chan_layer #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [`DL_QM_VEC_W-1:0] qm,
    input wire [`DL_CHAN_FRAC_W-1:0] a_frac,
    input wire a_valid,
    input wire [$clog2(N_LAYERS)-1:0] a_row,
    input wire [N_LAYERS*2*`DL_CHAN_A_W-1:0] a_data,
    input wire [N_LAYERS*`DL_CHAN_C_EXP_W-1:0] c_exp,
    input wire [N_LAYERS*`DL_MU_W-1:0] mu_flat,
    input wire [N_LAYERS*`DL_MU_W-1:0] nu_flat,
    input wire [N_LAYERS*(`DL_RCP_W+`DL_RCP_E_W)-1:0] nu_rcp_flat,

    output wire [N_LAYERS*(`DL_RCP_W+`DL_SCALE_E_W)-1:0] llr_scale,
    output wire [N_LAYERS*`DL_SINR_W-1:0] sinr,
    output wire row_valid,
    output wire [$clog2(N_LAYERS)-1:0] row_index,
    output wire [N_LAYERS*2*`DL_A_W+`DL_CHAN_XSHIFT_W-1:0] row_data,
    output wire done
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam [31:0] N_WORD = N_LAYERS;
  localparam [IDX_W:0] N_COUNT = N_WORD[IDX_W:0];
  localparam A_W = `DL_CHAN_A_W;
  localparam B_W = 80;
  localparam MU_W = `DL_MU_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam SE_W = `DL_SCALE_E_W;
  localparam RCP_W = M_W + E_W;
  localparam SCALE_W = M_W + SE_W;
  localparam OUT_W = `DL_A_W;
  localparam C_EXP_W = `DL_CHAN_C_EXP_W;
  localparam XSHIFT_W = `DL_CHAN_XSHIFT_W;
  localparam SINR_W = `DL_SINR_W;
  localparam LENGTH_W = 7;
  localparam QM_W = 2;
  localparam POWER_W = 20;
  // log2 in units of 2^-12, indexed by the eight bits below the leading one
  localparam LOG_INDEX_W = 8;
  localparam LOG_FRAC = 12;
  localparam LOG_W = LENGTH_W + LOG_FRAC;
  // SINR record: the log2 difference times 10 log10(2) (12330 in units of 2^-12), rounded to Q7.8
  localparam DB_W = 36;
  localparam [DB_W-1:0] DB_PER_LOG2 = 12330;
  localparam DB_ROUND = 16;
  // Rows of A are normalized to 16 bits, and P_l has 20 fraction bits
  localparam signed [XSHIFT_W-1:0] ROW_BITS = 15;
  localparam [LENGTH_W-1:0] SCALE_BITS = M_W;
  localparam [SE_W-1:0] POWER_FRAC = POWER_W;

  function automatic [LENGTH_W-1:0] bit_length;
    input [B_W-1:0] value;
    integer b;
    begin
      bit_length = {LENGTH_W{1'b0}};
      for (b = 0; b < B_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[LENGTH_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  function automatic [POWER_W-1:0] column_power;
    input [QM_W-1:0] qm_code;
    begin
      case (qm_code)
        `DL_QM_QPSK: column_power = 524288;
        `DL_QM_16QAM: column_power = 104858;
        `DL_QM_64QAM: column_power = 24966;
        default: column_power = 6168;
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
      layers_reg <= {`DL_LAYERS_W{1'b0}};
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
  wire [LENGTH_W-1:0] mu_length = bit_length({{(B_W - MU_W) {1'b0}}, mu});
  wire [LENGTH_W-1:0] nu_length = bit_length({{(B_W - MU_W) {1'b0}}, nu});
  wire [MU_W+LOG_INDEX_W-1:0] mu_shifted = {mu, {LOG_INDEX_W{1'b0}}} >> (mu_length - 1'b1);
  wire [MU_W+LOG_INDEX_W-1:0] nu_shifted = {nu, {LOG_INDEX_W{1'b0}}} >> (nu_length - 1'b1);
  wire [LOG_FRAC-1:0] mu_table;
  wire [LOG_FRAC-1:0] nu_table;

  dl_chan_log2 u_log2_mu (
      .index(mu_shifted[LOG_INDEX_W-1:0]),
      .value(mu_table)
  );

  dl_chan_log2 u_log2_nu (
      .index(nu_shifted[LOG_INDEX_W-1:0]),
      .value(nu_table)
  );

  wire [LOG_W-1:0] mu_log = {mu_length - 1'b1, {LOG_FRAC{1'b0}}} + {{LENGTH_W{1'b0}}, mu_table};
  wire [LOG_W-1:0] nu_log = {nu_length - 1'b1, {LOG_FRAC{1'b0}}} + {{LENGTH_W{1'b0}}, nu_table};

  integer m;

  // Stage 1
  reg s1_valid_reg;
  reg s1_used_reg;
  reg [IDX_W-1:0] s1_index_reg;
  reg [MU_W+M_W-1:0] s1_product_reg;
  reg [POWER_W-1:0] s1_power_reg;
  reg [E_W-1:0] s1_e_reg;
  reg [LOG_W:0] s1_log_diff_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= go;
    end
    s1_used_reg <= used;
    s1_index_reg <= index;
    s1_product_reg <= mu * nu_m;
    s1_power_reg <= column_power(qm[index*QM_W+:QM_W]);
    s1_e_reg <= nu_e;
    s1_log_diff_reg <= {1'b0, mu_log} - {1'b0, nu_log};
  end

  // Stage 2
  reg s2_valid_reg;
  reg s2_used_reg;
  reg [IDX_W-1:0] s2_index_reg;
  reg [MU_W+M_W+POWER_W-1:0] s2_product_reg;
  reg [E_W-1:0] s2_e_reg;
  reg [DB_W-1:0] s2_db_reg;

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
    s2_db_reg <= $signed({{(DB_W - LOG_W - 1) {s1_log_diff_reg[LOG_W]}}, s1_log_diff_reg}) * $signed(DB_PER_LOG2);
  end

  // Stage 3
  wire [LENGTH_W-1:0] product_length = bit_length({{(B_W - MU_W - M_W - POWER_W) {1'b0}}, s2_product_reg});
  wire [LENGTH_W-1:0] product_shift = product_length - SCALE_BITS;
  wire [MU_W+M_W+POWER_W:0] product_biased = {1'b0, s2_product_reg} +
      ({{(MU_W + M_W + POWER_W) {1'b0}}, 1'b1} << (product_shift - 1'b1));
  // The rounded mantissa is 16 bits plus a carry, the exponent 7 bits and the
  // record the middle 16 bits of the scaled difference
  wire [MU_W+M_W+POWER_W:0] product_rounded = product_biased >> product_shift;
  wire [SE_W:0] scale_e = {1'b0, s2_e_reg} + POWER_FRAC - product_shift;
  wire scale_carry = product_rounded[M_W];
  wire [DB_W-1:0] db_biased = s2_db_reg + ({{(DB_W - 1) {1'b0}}, 1'b1} << (DB_ROUND - 1)) -
      {{(DB_W - 1) {1'b0}}, s2_db_reg[DB_W-1]};

  reg [N*SCALE_W-1:0] llr_scale_reg;
  reg [N*SINR_W-1:0] sinr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= s2_valid_reg && (s2_index_reg == {IDX_W{1'b1}});
    end
  end

  // LLR scale and SINR, one enable per layer
  wire [SCALE_W-1:0] scale_value = !s2_used_reg ? {SCALE_W{1'b0}} : scale_carry ?
      {scale_e[SE_W-1:0] - 1'b1, 1'b1, {(M_W - 1) {1'b0}}} :
      {scale_e[SE_W-1:0], product_rounded[M_W-1:0]};
  wire [SINR_W-1:0] sinr_value = s2_used_reg ? db_biased[DB_ROUND+SINR_W-1:DB_ROUND] : {SINR_W{1'b0}};
  genvar layer;

  generate
    for (layer = 0; layer < N; layer = layer + 1) begin : g_layer_write
      always @(posedge clk) begin
        if (s2_valid_reg && (s2_index_reg == layer)) begin
          llr_scale_reg[layer*SCALE_W+:SCALE_W] <= scale_value;
          sinr_reg[layer*SINR_W+:SINR_W] <= sinr_value;
        end
      end
    end
  endgenerate

  assign llr_scale = llr_scale_reg;
  assign sinr = sinr_reg;
  assign done = done_reg;

  // Rows of A: scale by 2^k_m, peak and row shift, normalize
  wire [N*B_W-1:0] entry_peak;
  wire [N*2*OUT_W-1:0] entry_out;
  reg r1_valid_reg;
  reg r1_used_reg;
  reg [IDX_W-1:0] r1_index_reg;
  reg r2_valid_reg;
  reg r2_used_reg;
  reg [IDX_W-1:0] r2_index_reg;
  reg r3_valid_reg;
  reg r3_used_reg;
  reg [IDX_W-1:0] r3_index_reg;
  reg signed [XSHIFT_W-1:0] r3_row_shift_reg;
  wire signed [XSHIFT_W-1:0] row_shift_next;
  genvar gi;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_entry
      dl_chan_anorm #(
          .A_W  (A_W),
          .B_W  (B_W),
          .OUT_W(OUT_W)
      ) u_entry (
          .clk(clk),
          .keep(gi < layers),
          .in_re(a_data[gi*2*A_W+:A_W]),
          .in_im(a_data[gi*2*A_W+A_W+:A_W]),
          .c_exp(c_exp[gi*C_EXP_W+:C_EXP_W]),
          .used(r3_used_reg),
          .row_shift(row_shift_next),
          .peak_bits(entry_peak[gi*B_W+:B_W]),
          .out_re(entry_out[gi*2*OUT_W+:OUT_W]),
          .out_im(entry_out[gi*2*OUT_W+OUT_W+:OUT_W])
      );
    end
  endgenerate

  // The bit length of the largest magnitude is that of the OR of all
  // magnitudes, which avoids a chain of wide compares.
  reg [B_W-1:0] peak_bits;

  always @(*) begin
    peak_bits = {B_W{1'b0}};
    for (m = 0; m < N; m = m + 1) begin
      peak_bits = peak_bits | entry_peak[m*B_W+:B_W];
    end
  end

  wire [LENGTH_W-1:0] peak_length = bit_length(peak_bits);
  // Every entry registers the row shift itself, so it leaves here unregistered
  assign row_shift_next = $signed({1'b0, peak_length}) - ROW_BITS;
  reg row_valid_reg;
  reg [IDX_W-1:0] row_index_reg;
  reg [XSHIFT_W-1:0] row_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg  <= 1'b0;
      r2_valid_reg  <= 1'b0;
      r3_valid_reg  <= 1'b0;
      row_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg  <= a_valid;
      r2_valid_reg  <= r1_valid_reg;
      r3_valid_reg  <= r2_valid_reg;
      row_valid_reg <= r3_valid_reg;
    end
    r1_used_reg <= {{(`DL_LAYERS_W - IDX_W) {1'b0}}, a_row} < layers;
    r1_index_reg <= a_row;
    r2_used_reg <= r1_used_reg;
    r2_index_reg <= r1_index_reg;
    r3_used_reg <= r2_used_reg;
    r3_index_reg <= r2_index_reg;
    r3_row_shift_reg <= row_shift_next;
    row_index_reg <= r3_index_reg;
    row_shift_reg <= r3_used_reg ? $signed({1'b0, a_frac}) - r3_row_shift_reg : {XSHIFT_W{1'b0}};
  end

  assign row_valid = row_valid_reg;
  assign row_index = row_index_reg;
  assign row_data  = {row_shift_reg, entry_out};

endmodule
