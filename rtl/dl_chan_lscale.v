// Pivot scaling of dl_chan, columns of L and rows of V
//
// L_ij = sat(rnd(U_ij * m_j, e_j - 18), 2^25 - 1) for an entry of U, and
// V_kj = rnd(W_kj * m_k, 9) for an entry of W, which always fits U_W bits.
`include "dl_defs.vh"

module dl_chan_lscale #(
    parameter N_LAYERS = 16,
    parameter U_W = 33,
    parameter L_W = 26
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire in_v,
    input wire [$clog2(N_LAYERS)-1:0] in_row,
    input wire [$clog2(N_LAYERS)-1:0] in_col,
    input wire [U_W-1:0] in_u_re,
    input wire [U_W-1:0] in_u_im,
    input wire [`DL_RCP_W-1:0] in_m,
    input wire [`DL_RCP_E_W-1:0] in_e,

    output wire out_valid,
    output wire out_v,
    output wire [$clog2(N_LAYERS)-1:0] out_row,
    output wire [$clog2(N_LAYERS)-1:0] out_col,
    output wire [U_W-1:0] out_re,
    output wire [U_W-1:0] out_im
);

  localparam IDX_W = $clog2(N_LAYERS);
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam L_FRAC = `DL_CHAN_L_FRAC;
  localparam SHIFT_W = E_W + 1;
  localparam STAGES = 2;
  localparam [L_W-1:0] L_MAX = {1'b0, {(L_W - 1) {1'b1}}};
  localparam P_W = U_W + M_W + 1;
  localparam [SHIFT_W-1:0] V_SHIFT = `DL_CHAN_V_SHIFT;

  // The caller registers the U entry, pivot and exponent, so the product
  // is taken straight from the inputs
  reg lq_valid_reg[0:STAGES-1];
  reg lq_v_reg[0:STAGES-1];
  reg [IDX_W-1:0] lq_row_reg[0:STAGES-1];
  reg [IDX_W-1:0] lq_col_reg[0:STAGES-1];
  reg [E_W-1:0] lq_e_reg[0:STAGES-1];
  reg [P_W-1:0] lq_p_re_reg[0:STAGES-1];
  reg [P_W-1:0] lq_p_im_reg[0:STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      lq_valid_reg[0] <= 1'b0;
      lq_valid_reg[1] <= 1'b0;
    end else begin
      lq_valid_reg[0] <= in_valid;
      lq_valid_reg[1] <= lq_valid_reg[0];
    end
    lq_v_reg[0] <= in_v;
    lq_v_reg[1] <= lq_v_reg[0];
    lq_row_reg[0] <= in_row;
    lq_col_reg[0] <= in_col;
    lq_e_reg[0] <= in_e;
    lq_p_re_reg[0] <= $signed(in_u_re) * $signed({1'b0, in_m});
    lq_p_im_reg[0] <= $signed(in_u_im) * $signed({1'b0, in_m});
    lq_row_reg[1] <= lq_row_reg[0];
    lq_col_reg[1] <= lq_col_reg[0];
    lq_e_reg[1] <= lq_e_reg[0];
    lq_p_re_reg[1] <= lq_p_re_reg[0];
    lq_p_im_reg[1] <= lq_p_im_reg[0];
  end

  function automatic [L_W-1:0] scale_l;
    input [P_W-1:0] value;
    input [E_W-1:0] exponent;
    reg [P_W+2:0] wide;
    reg [P_W+2:0] biased;
    // Only the saturated low bits leave the function
    reg [P_W+2:0] shifted;
    reg signed [SHIFT_W-1:0] shift;
    begin
      wide  = {{3{value[P_W-1]}}, value};
      shift = $signed({1'b0, exponent}) - L_FRAC;
      if (shift <= 0) begin
        shifted = wide << (-shift);
      end else begin
        biased  = wide + ({{(P_W + 2) {1'b0}}, 1'b1} << (shift - 1)) - {{(P_W + 2) {1'b0}}, value[P_W-1]};
        shifted = $signed(biased) >>> shift;
      end
      if ($signed(shifted) > $signed({{(P_W + 3 - L_W) {1'b0}}, L_MAX})) begin
        scale_l = L_MAX;
      end else if ($signed(shifted) < -$signed({{(P_W + 3 - L_W) {1'b0}}, L_MAX})) begin
        scale_l = -L_MAX;
      end else begin
        scale_l = shifted[L_W-1:0];
      end
    end
  endfunction

  // |W_kj * m_k| < 2^41, so the rounded value keeps its sign in U_W bits
  function automatic [U_W-1:0] scale_v;
    input [P_W-1:0] value;
    reg [P_W-1:0] biased;
    reg [P_W-1:0] shifted;
    begin
      biased  = value + ({{(P_W - 1) {1'b0}}, 1'b1} << (V_SHIFT - 1)) - {{(P_W - 1) {1'b0}}, value[P_W-1]};
      shifted = $signed(biased) >>> V_SHIFT;
      scale_v = shifted[U_W-1:0];
    end
  endfunction

  wire [L_W-1:0] l_re = scale_l(lq_p_re_reg[STAGES-1], lq_e_reg[STAGES-1]);
  wire [L_W-1:0] l_im = scale_l(lq_p_im_reg[STAGES-1], lq_e_reg[STAGES-1]);

  assign out_valid = lq_valid_reg[STAGES-1];
  assign out_row = lq_row_reg[STAGES-1];
  assign out_col = lq_col_reg[STAGES-1];
  assign out_v = lq_v_reg[STAGES-1];
  assign out_re = lq_v_reg[STAGES-1] ? scale_v(lq_p_re_reg[STAGES-1]) : {{(U_W - L_W) {l_re[L_W-1]}}, l_re};
  assign out_im = lq_v_reg[STAGES-1] ? scale_v(lq_p_im_reg[STAGES-1]) : {{(U_W - L_W) {l_im[L_W-1]}}, l_im};

endmodule
