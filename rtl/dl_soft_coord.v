// Soft bits of one real coordinate: max-log LLRs for up to four bits
//
// Both kinds of LLR reduce to one form. With C(v) = v^2*g - 2*v*w over the
// grid values v, each bit's LLR is the smallest C over the values with the
// bit set minus the smallest over the others, scaled and rounded. For MMSE
// LLRs g = 2^20 and w = u*2^10 (u the unbiased estimate), for search LLRs
// g = G_pp and w = z + G_pp*d. C is convex in v, so we find the grid minimum
// from the signs at the midpoints and compare it against the nearest value of
// the other label on either side. Nine register stages, the first of them
// on the inputs.
`include "dl_defs.vh"

module dl_soft_coord (
    input wire clk,

    input wire [`DL_X_W-1:0] x,
    input wire [`DL_D_W-1:0] d,
    input wire [`DL_Z_W-1:0] z,
    input wire [`DL_QM_W-1:0] qm,
    input wire search,
    input wire [`DL_GZ_W-2:0] gpp,
    input wire [`DL_RCP_W-1:0] mu_m,
    input wire [`DL_RCP_E_W-1:0] mu_e,
    input wire [`DL_RCP_W-1:0] scale_m,
    input wire [`DL_SCALE_E_W-1:0] scale_shift,

    output wire [`DL_COORD_BITS*`DL_LLR_W-1:0] llr
);

  localparam X_W = `DL_X_W;
  localparam D_W = `DL_D_W;
  localparam Z_W = `DL_Z_W;
  localparam GPP_W = `DL_GZ_W - 1;
  localparam RCP_W = `DL_RCP_W;
  localparam RCP_E_W = `DL_RCP_E_W;
  localparam LLR_W = `DL_LLR_W;
  localparam XM_W = X_W + RCP_W;
  localparam GD_W = GPP_W + D_W + 1;
  localparam W_W = Z_W + 1;
  localparam QM_W = `DL_QM_W;
  localparam BITS = `DL_COORD_BITS;
  localparam LEVELS = `DL_PAM_LEVELS;
  localparam HALF = LEVELS / 2;
  // a^2 and 2a for the largest grid magnitude a = LEVELS - 1
  localparam SQUARE_W = $clog2((LEVELS - 1) * (LEVELS - 1) + 1);
  localparam TWICE_W = $clog2(2 * (LEVELS - 1) + 1);
  localparam P_W = GPP_W + SQUARE_W;
  localparam Q_W = W_W + TWICE_W;
  localparam C_W = Q_W + 1;
  localparam T_W = W_W + 1;
  localparam DELTA_W = C_W + 1;
  localparam SCALED_W = DELTA_W + RCP_W;
  localparam U_MAX = (1 << (X_W - 1)) - 1;
  // Headroom of the left-shifted estimate
  localparam U_HEADROOM = 8;
  localparam U_W = XM_W + U_HEADROOM;
  localparam MMSE_G_SHIFT = 20;
  localparam MMSE_W_SHIFT = 10;
  localparam U_EXP_BIAS = 24;
  localparam [LLR_W-1:0] LLR_MAX = {1'b0, {(LLR_W - 1) {1'b1}}};

  // Stage 0: inputs
  reg [X_W-1:0] x0_reg;
  reg [D_W-1:0] d0_reg;
  reg [Z_W-1:0] z0_reg;
  reg [QM_W-1:0] qm0_reg;
  reg search0_reg;
  reg [GPP_W-1:0] gpp0_reg;
  reg [RCP_W-1:0] mu_m0_reg;
  reg [RCP_E_W-1:0] mu_e0_reg;
  reg [RCP_W-1:0] scale_m0_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift0_reg;

  always @(posedge clk) begin
    x0_reg <= x;
    d0_reg <= d;
    z0_reg <= z;
    qm0_reg <= qm;
    search0_reg <= search;
    gpp0_reg <= gpp;
    mu_m0_reg <= mu_m;
    mu_e0_reg <= mu_e;
    scale_m0_reg <= scale_m;
    scale_shift0_reg <= scale_shift;
  end

  // Stage 1: x*(1/mu) and G_pp*d
  reg [XM_W-2:0] xm_magnitude_reg;
  reg xm_negative_reg;
  reg signed [GD_W-1:0] gd_reg;
  reg signed [Z_W-1:0] z1_reg;
  reg [GPP_W-1:0] gpp1_reg;
  reg [RCP_E_W-1:0] mu_e1_reg;
  reg [QM_W-1:0] qm1_reg;
  reg search1_reg;
  reg [RCP_W-1:0] scale_m1_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift1_reg;

  wire signed [XM_W-1:0] xm = $signed(x0_reg) * $signed({1'b0, mu_m0_reg});
  wire [XM_W-2:0] xm_negated = -xm[XM_W-2:0];

  always @(posedge clk) begin
    xm_magnitude_reg <= xm[XM_W-1] ? xm_negated : xm[XM_W-2:0];
    xm_negative_reg <= xm[XM_W-1];
    gd_reg <= $signed({1'b0, gpp0_reg}) * $signed(d0_reg);
    z1_reg <= z0_reg;
    gpp1_reg <= gpp0_reg;
    mu_e1_reg <= mu_e0_reg;
    qm1_reg <= qm0_reg;
    search1_reg <= search0_reg;
    scale_m1_reg <= scale_m0_reg;
    scale_shift1_reg <= scale_shift0_reg;
  end

  // Stage 2: unbiased estimate u = sat(rnd(x*m, e - 24)) or residual w
  wire signed [RCP_E_W:0] u_shift = $signed({1'b0, mu_e1_reg}) - U_EXP_BIAS;
  wire u_shift_left = (u_shift <= 0);
  wire [RCP_E_W:0] left_amount = -u_shift;
  wire [RCP_E_W:0] right_amount = u_shift - 1;
  wire [U_W-1:0] u_left = {{(U_HEADROOM + 1) {1'b0}}, xm_magnitude_reg} << left_amount;
  wire [XM_W-1:0] u_truncated = {1'b0, xm_magnitude_reg} >> right_amount;
  wire [XM_W-1:0] u_right = (u_truncated + 1'b1) >> 1;
  wire [U_W-1:0] u_rounded = u_shift_left ? u_left : {{U_HEADROOM{1'b0}}, u_right};
  wire [X_W-2:0] u_magnitude = (u_rounded > U_MAX) ? U_MAX[X_W-2:0] : u_rounded[X_W-2:0];
  wire signed [W_W-1:0] u_wide = {{(W_W - X_W + 1) {1'b0}}, u_magnitude};

  reg [GPP_W-1:0] g_reg;
  reg signed [W_W-1:0] w_reg;
  reg [QM_W-1:0] qm2_reg;
  reg [RCP_W-1:0] scale_m2_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift2_reg;

  always @(posedge clk) begin
    g_reg <= search1_reg ? gpp1_reg : (1 << MMSE_G_SHIFT);
    if (search1_reg) begin
      w_reg <= {z1_reg[Z_W-1], z1_reg} + {{(W_W - GD_W) {gd_reg[GD_W-1]}}, gd_reg};
    end else begin
      w_reg <= xm_negative_reg ? -(u_wide <<< MMSE_W_SHIFT) : (u_wide <<< MMSE_W_SHIFT);
    end
    qm2_reg <= qm1_reg;
    scale_m2_reg <= scale_m1_reg;
    scale_shift2_reg <= scale_shift1_reg;
  end

  // Stage 3: a^2*g and 2a*w for a = 1, 3, ..., 15, and the slope signs
  // at the midpoints 2j - 14 between grid positions j and j + 1
  reg [HALF*P_W-1:0] square_reg;
  reg [HALF*Q_W-1:0] linear_reg;
  reg [LEVELS-2:0] falling_reg;
  reg [QM_W-1:0] qm3_reg;
  reg [RCP_W-1:0] scale_m3_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift3_reg;

  genvar a;
  genvar j;
  generate
    for (a = 0; a < HALF; a = a + 1) begin : g_level
      localparam [SQUARE_W-1:0] SQUARE = (2 * a + 1) * (2 * a + 1);
      localparam [TWICE_W-1:0] TWICE = 2 * (2 * a + 1);
      always @(posedge clk) begin
        square_reg[a*P_W+:P_W] <= g_reg * SQUARE;
        linear_reg[a*Q_W+:Q_W] <= w_reg * $signed({1'b0, TWICE});
      end
    end

    for (j = 0; j < LEVELS - 1; j = j + 1) begin : g_mid
      localparam signed [TWICE_W:0] MID = 2 * j - (LEVELS - 2);
      wire signed [T_W-1:0] slope = $signed({1'b0, g_reg}) * MID - w_reg;
      always @(posedge clk) begin
        falling_reg[j] <= slope[T_W-1];
      end
    end
  endgenerate

  always @(posedge clk) begin
    qm3_reg <= qm2_reg;
    scale_m3_reg <= scale_m2_reg;
    scale_shift3_reg <= scale_shift2_reg;
  end

  // Stage 4: cost of every grid position (v = 2j - 15) and the selects
  reg [LEVELS-1:0] valid_mask;
  reg [LEVELS-1:0] low_mask;
  reg [LEVELS-1:0] high_mask;
  reg [BITS*LEVELS-1:0] label_mask;
  reg [BITS-1:0] bit_used;

  function automatic [BITS*LEVELS-1:0] labels;
    input [LEVELS-1:0] bit3;
    input [LEVELS-1:0] bit2;
    input [LEVELS-1:0] bit1;
    input [LEVELS-1:0] bit0;
    begin
      labels = {bit3, bit2, bit1, bit0};
    end
  endfunction

  // Bit labels of TS 38.211 section 5.1 by grid position, one word per bit
  always @(*) begin
    case (qm3_reg)
      `DL_QM_QPSK: begin
        valid_mask = 'h0180;
        low_mask   = 'h007f;
        high_mask  = 'h00ff;
        label_mask = labels('h0000, 'h0000, 'h0000, 'h0080);
        bit_used   = 'b0001;
      end
      `DL_QM_16QAM: begin
        valid_mask = 'h03c0;
        low_mask   = 'h003f;
        high_mask  = 'h01ff;
        label_mask = labels('h0000, 'h0000, 'h0240, 'h00c0);
        bit_used   = 'b0011;
      end
      `DL_QM_64QAM: begin
        valid_mask = 'h0ff0;
        low_mask   = 'h000f;
        high_mask  = 'h07ff;
        label_mask = labels('h0000, 'h0990, 'h0c30, 'h00f0);
        bit_used   = 'b0111;
      end
      default: begin
        valid_mask = 'hffff;
        low_mask   = 'h0000;
        high_mask  = 'h7fff;
        label_mask = labels('h9999, 'hc3c3, 'hf00f, 'h00ff);
        bit_used   = 'b1111;
      end
    endcase
  end

  // Every position at or below a set bit
  function automatic [LEVELS-1:0] smear_down;
    input [LEVELS-1:0] value;
    integer shift;
    begin
      smear_down = value;
      for (shift = 1; shift < LEVELS; shift = shift + 1) begin
        smear_down = smear_down | (value >> shift);
      end
    end
  endfunction

  wire [LEVELS-1:0] below = ({1'b0, falling_reg} | low_mask) & high_mask;
  wire [LEVELS-1:0] at_min = {below[LEVELS-2:0], 1'b1} & ~below;

  reg [LEVELS*C_W-1:0] cost_reg;
  reg [BITS*LEVELS-1:0] prev_select_reg;
  reg [BITS*LEVELS-1:0] next_select_reg;
  reg [LEVELS-1:0] min_select_reg;
  reg [BITS-1:0] min_bit_reg;
  reg [BITS-1:0] bit_used_reg;
  reg [RCP_W-1:0] scale_m4_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift4_reg;

  generate
    for (j = 0; j < LEVELS; j = j + 1) begin : g_cost
      localparam LEVEL = (j >= HALF) ? j - HALF : HALF - 1 - j;
      wire signed [C_W-1:0] square_wide = {{(C_W - P_W) {1'b0}}, square_reg[LEVEL*P_W+:P_W]};
      wire signed [C_W-1:0] linear_wide = {linear_reg[LEVEL*Q_W+Q_W-1], linear_reg[LEVEL*Q_W+:Q_W]};
      always @(posedge clk) begin
        cost_reg[j*C_W+:C_W] <= (j >= HALF) ? square_wide - linear_wide : square_wide + linear_wide;
      end
    end

    for (j = 0; j < BITS; j = j + 1) begin : g_bit
      wire [LEVELS-1:0] ones = label_mask[LEVELS*j+:LEVELS];
      wire min_bit = |(at_min & ones);
      wire [LEVELS-1:0] other = (min_bit ? ~ones : ones) & valid_mask;
      wire [LEVELS-1:0] lower = other & below;
      wire [LEVELS-1:0] upper = other & ~below & ~at_min;
      wire [LEVELS-1:0] lower_smear = smear_down(lower);
      always @(posedge clk) begin
        prev_select_reg[LEVELS*j+:LEVELS] <= lower & ~(lower_smear >> 1);
        next_select_reg[LEVELS*j+:LEVELS] <= upper & (~upper + 1'b1);
        min_bit_reg[j] <= min_bit;
      end
    end
  endgenerate

  always @(posedge clk) begin
    min_select_reg <= at_min;
    bit_used_reg <= bit_used;
    scale_m4_reg <= scale_m3_reg;
    scale_shift4_reg <= scale_shift3_reg;
  end

  // Stage 5: costs at the minimum and at the nearest other labels
  reg [BITS*C_W-1:0] cost_min_reg;
  reg [BITS*C_W-1:0] cost_prev_reg;
  reg [BITS*C_W-1:0] cost_next_reg;
  reg [BITS-1:0] has_prev_reg;
  reg [BITS-1:0] has_next_reg;
  reg [BITS-1:0] min_bit5_reg;
  reg [BITS-1:0] bit_used5_reg;
  reg [RCP_W-1:0] scale_m5_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift5_reg;

  function automatic [C_W-1:0] pick_cost;
    input [LEVELS-1:0] select;
    input [LEVELS*C_W-1:0] costs;
    integer position;
    begin
      pick_cost = {C_W{1'b0}};
      for (position = 0; position < LEVELS; position = position + 1) begin
        pick_cost = pick_cost | (costs[position*C_W+:C_W] & {C_W{select[position]}});
      end
    end
  endfunction

  generate
    for (j = 0; j < BITS; j = j + 1) begin : g_pick
      always @(posedge clk) begin
        cost_min_reg[j*C_W+:C_W] <= pick_cost(min_select_reg, cost_reg);
        cost_prev_reg[j*C_W+:C_W] <= pick_cost(prev_select_reg[LEVELS*j+:LEVELS], cost_reg);
        cost_next_reg[j*C_W+:C_W] <= pick_cost(next_select_reg[LEVELS*j+:LEVELS], cost_reg);
        has_prev_reg[j] <= |prev_select_reg[LEVELS*j+:LEVELS];
        has_next_reg[j] <= |next_select_reg[LEVELS*j+:LEVELS];
      end
    end
  endgenerate

  always @(posedge clk) begin
    min_bit5_reg <= min_bit_reg;
    bit_used5_reg <= bit_used_reg;
    scale_m5_reg <= scale_m4_reg;
    scale_shift5_reg <= scale_shift4_reg;
  end

  // Stage 6: |LLR| before scaling, never negative because C is smallest at
  // the minimum
  reg [BITS*DELTA_W-1:0] delta_reg;
  reg [BITS-1:0] min_bit6_reg;
  reg [BITS-1:0] bit_used6_reg;
  reg [RCP_W-1:0] scale_m6_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift6_reg;

  generate
    for (j = 0; j < BITS; j = j + 1) begin : g_delta
      wire signed [DELTA_W-1:0] cost_min = {cost_min_reg[j*C_W+C_W-1], cost_min_reg[j*C_W+:C_W]};
      wire signed [DELTA_W-1:0] cost_prev = {cost_prev_reg[j*C_W+C_W-1], cost_prev_reg[j*C_W+:C_W]};
      wire signed [DELTA_W-1:0] cost_next = {cost_next_reg[j*C_W+C_W-1], cost_next_reg[j*C_W+:C_W]};
      wire signed [DELTA_W-1:0] to_prev = cost_prev - cost_min;
      wire signed [DELTA_W-1:0] to_next = cost_next - cost_min;
      wire take_next = !has_prev_reg[j] || (has_next_reg[j] && (cost_next < cost_prev));
      always @(posedge clk) begin
        delta_reg[j*DELTA_W+:DELTA_W] <= take_next ? to_next : to_prev;
      end
    end
  endgenerate

  always @(posedge clk) begin
    min_bit6_reg <= min_bit5_reg;
    bit_used6_reg <= bit_used5_reg;
    scale_m6_reg <= scale_m5_reg;
    scale_shift6_reg <= scale_shift5_reg;
  end

  // Stage 7: scale
  reg [BITS*SCALED_W-1:0] scaled_reg;
  reg [BITS-1:0] min_bit7_reg;
  reg [BITS-1:0] bit_used7_reg;
  reg [`DL_SCALE_E_W-1:0] scale_shift7_reg;

  generate
    for (j = 0; j < BITS; j = j + 1) begin : g_scale
      always @(posedge clk) begin
        scaled_reg[j*SCALED_W+:SCALED_W] <= delta_reg[j*DELTA_W+:DELTA_W] * scale_m6_reg;
      end
    end
  endgenerate

  always @(posedge clk) begin
    min_bit7_reg <= min_bit6_reg;
    bit_used7_reg <= bit_used6_reg;
    scale_shift7_reg <= scale_shift6_reg;
  end

  // Stage 8: round, clip to 127 and sign. 255 or more before the last halving
  // always clips, so the shifted value is cut to eight bits.
  reg [BITS*LLR_W-1:0] llr_reg;

  generate
    for (j = 0; j < BITS; j = j + 1) begin : g_round
      wire [SCALED_W-1:0] shifted = scaled_reg[j*SCALED_W+:SCALED_W] >> (scale_shift7_reg - 1'b1);
      wire [LLR_W-1:0] magnitude = (shifted >= {{(SCALED_W - LLR_W) {1'b0}}, {LLR_W{1'b1}}}) ? LLR_MAX :
          ((shifted[LLR_W-1:0] + 1'b1) >> 1);
      always @(posedge clk) begin
        llr_reg[j*LLR_W+:LLR_W] <= !bit_used7_reg[j] ? {LLR_W{1'b0}} : min_bit7_reg[j] ? -magnitude : magnitude;
      end
    end
  endgenerate

  assign llr = llr_reg;

endmodule
