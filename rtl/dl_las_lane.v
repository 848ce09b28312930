// Search lane of dl_las: step, edge clamp and cost change of one coordinate
//
// The step is lambda = 2*rnd(z*m, e) with (m, e) the stored reciprocal of
// 2*G_pp, cut back to the grid edge when d + lambda would leave the grid, and
// the cost change F = lambda^2*G_pp - 2*lambda*z is exact. We round the
// magnitude, which gives the ties-away-from-zero rounding of the numerics.
// Five register stages from the inputs to the outputs.
`include "dl_defs.vh"

module dl_las_lane #(
    parameter Z_W = `DL_Z_W,
    parameter D_W = `DL_D_W,
    parameter GPP_W = `DL_GZ_W - 1,
    parameter RCP_W = `DL_RCP_W,
    parameter RCP_E_W = `DL_RCP_E_W,
    parameter LAMBDA_W = `DL_LAMBDA_STEP_W,
    parameter F_W = `DL_F_W
) (
    input wire clk,

    input wire [Z_W-1:0] z,
    input wire [D_W-1:0] d,
    input wire [GPP_W-1:0] gpp,
    input wire [RCP_W-1:0] rcp_m,
    input wire [RCP_E_W-1:0] rcp_e,
    input wire [`DL_QM_W-1:0] qm,
    input wire enable,

    output reg candidate,
    output reg [F_W-1:0] cost,
    output reg [LAMBDA_W-1:0] lambda
);

  localparam PROD_W = Z_W - 1 + RCP_W;
  localparam HALF_W = `DL_COORD_BITS;
  localparam SQ_W = 2 * LAMBDA_W;
  localparam GAIN_W = SQ_W + GPP_W;
  localparam ZL_W = Z_W + LAMBDA_W;

  // Stage 0: ones' complement of a negative z. The carry of the negation
  // goes into the product as one more mantissa, because a ripple through
  // the low bits of z does not fit behind the input budget. The most
  // negative z keeps magnitude 0, as -z does in these bits.
  wire signed [Z_W-1:0] z_signed = z;
  wire z_low_zero = (z[Z_W-2:0] == {(Z_W - 1) {1'b0}});
  wire z_complement = z_signed[Z_W-1] && !z_low_zero;

  reg [Z_W-2:0] magnitude_reg;
  reg carry0_reg;
  reg negative0_reg;
  reg signed [Z_W-1:0] z0_reg;
  reg signed [D_W-1:0] d0_reg;
  reg [GPP_W-1:0] gpp0_reg;
  reg [RCP_W-1:0] rcp_m0_reg;
  reg [RCP_E_W-1:0] rcp_e0_reg;
  reg [`DL_QM_W-1:0] qm0_reg;
  reg enable0_reg;

  always @(posedge clk) begin
    magnitude_reg <= z_complement ? ~z[Z_W-2:0]
        : z_signed[Z_W-1] ? {(Z_W - 1) {1'b0}} : z[Z_W-2:0];
    carry0_reg <= z_complement;
    negative0_reg <= z_signed[Z_W-1];
    z0_reg <= z_signed;
    d0_reg <= d;
    gpp0_reg <= gpp;
    rcp_m0_reg <= rcp_m;
    rcp_e0_reg <= rcp_e;
    qm0_reg <= qm;
    enable0_reg <= enable;
  end

  // Stage 1: |z| times the mantissa
  reg [PROD_W-1:0] prod_reg;
  reg negative1_reg;
  reg [RCP_E_W-1:0] rcp_e1_reg;
  reg signed [Z_W-1:0] z1_reg;
  reg signed [D_W-1:0] d1_reg;
  reg [GPP_W-1:0] gpp1_reg;
  reg [`DL_QM_W-1:0] qm1_reg;
  reg enable1_reg;

  always @(posedge clk) begin
    prod_reg <= magnitude_reg * rcp_m0_reg
        + {{(PROD_W - RCP_W) {1'b0}}, carry0_reg ? rcp_m0_reg : {RCP_W{1'b0}}};
    negative1_reg <= negative0_reg;
    rcp_e1_reg <= rcp_e0_reg;
    z1_reg <= z0_reg;
    d1_reg <= d0_reg;
    gpp1_reg <= gpp0_reg;
    qm1_reg <= qm0_reg;
    enable1_reg <= enable0_reg;
  end

  // Stage 2: round, saturate and clamp at the grid edge. A half step of 15
  // already reaches the far edge from any grid point, so saturating there
  // gives the same clamped step as the full quotient.
  wire [RCP_E_W-1:0] shift = rcp_e1_reg - 1'b1;
  wire [PROD_W-1:0] truncated = prod_reg >> shift;
  wire saturate = (truncated >= 30);
  wire [HALF_W-1:0] half_rounded = truncated[HALF_W:1] + {{(HALF_W - 1) {1'b0}}, truncated[0]};
  wire [HALF_W-1:0] half_magnitude = (rcp_e1_reg == 0) ? {HALF_W{1'b0}}
      : saturate ? {HALF_W{1'b1}} : half_rounded;
  wire signed [LAMBDA_W-1:0] step_magnitude = {1'b0, half_magnitude, 1'b0};
  wire signed [LAMBDA_W-1:0] step_free = negative1_reg ? -step_magnitude : step_magnitude;

  reg signed [LAMBDA_W-1:0] edge_level;
  always @(*) begin
    case (qm1_reg)
      `DL_QM_QPSK: edge_level = 1;
      `DL_QM_16QAM: edge_level = 3;
      `DL_QM_64QAM: edge_level = 7;
      default: edge_level = 15;
    endcase
  end

  wire signed [LAMBDA_W-1:0] d_wide = {{(LAMBDA_W - D_W) {d1_reg[D_W-1]}}, d1_reg};
  wire signed [LAMBDA_W-1:0] step_up = edge_level - d_wide;
  wire signed [LAMBDA_W-1:0] step_down = -edge_level - d_wide;
  wire signed [LAMBDA_W-1:0] step = (step_free > step_up) ? step_up
      : (step_free < step_down) ? step_down : step_free;

  reg signed [LAMBDA_W-1:0] lambda2_reg;
  reg signed [Z_W-1:0] z2_reg;
  reg [GPP_W-1:0] gpp2_reg;
  reg enable2_reg;

  always @(posedge clk) begin
    lambda2_reg <= step;
    z2_reg <= z1_reg;
    gpp2_reg <= gpp1_reg;
    enable2_reg <= enable1_reg;
  end

  // Stage 3: lambda^2*G_pp and lambda*z
  wire signed [SQ_W-1:0] lambda_square = lambda2_reg * lambda2_reg;

  reg [GAIN_W-1:0] gain_reg;
  reg signed [ZL_W-1:0] lambda_z_reg;
  reg signed [LAMBDA_W-1:0] lambda3_reg;
  reg enable3_reg;

  always @(posedge clk) begin
    gain_reg <= lambda_square[SQ_W-1:0] * gpp2_reg;
    lambda_z_reg <= lambda2_reg * z2_reg;
    lambda3_reg <= lambda2_reg;
    enable3_reg <= enable2_reg;
  end

  // Stage 4: cost change
  wire signed [F_W-1:0] gain_wide = {{(F_W - GAIN_W) {1'b0}}, gain_reg};
  wire signed [F_W-1:0] lambda_z_twice = {lambda_z_reg[F_W-2:0], 1'b0};

  always @(posedge clk) begin
    cost <= gain_wide - lambda_z_twice;
    lambda <= lambda3_reg;
    candidate <= enable3_reg && (lambda3_reg != 0);
  end

endmodule
