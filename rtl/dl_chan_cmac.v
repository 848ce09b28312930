// One complex MAC of the dl_chan array, a * b or conj(a) * b
//
// The four real products are registered, combined into the real and
// imaginary parts, and then rounded by the lane's own shift, rnd(v, shift),
// which only the A terms use. A shift of zero passes the product unchanged.
`include "dl_defs.vh"

module dl_chan_cmac #(
    parameter A_W = 26,
    parameter B_W = 33,
    parameter SHIFT_W = 7,
    parameter LANE_W = 60
) (
    input wire clk,

    input wire in_conj,
    input wire [SHIFT_W-1:0] in_shift,
    input wire [A_W-1:0] in_a_re,
    input wire [A_W-1:0] in_a_im,
    input wire [B_W-1:0] in_b_re,
    input wire [B_W-1:0] in_b_im,

    output wire [LANE_W-1:0] out_re,
    output wire [LANE_W-1:0] out_im
);

  localparam PROD_W = A_W + B_W;
  localparam STAGES = 3;
  localparam [SHIFT_W-1:0] SHIFT_NONE = {SHIFT_W{1'b0}};
  // Every operand stays inside its saturation limit, so |v| < 2^(LANE_W - 2)
  // and a shift of LANE_W - 1 or more rounds every value to zero
  localparam [SHIFT_W-1:0] SHIFT_LIMIT = LANE_W - 1;

  // Operands
  reg signed [A_W-1:0] a_re_reg;
  reg signed [A_W-1:0] a_im_reg;
  reg signed [B_W-1:0] b_re_reg;
  reg signed [B_W-1:0] b_im_reg;
  reg conj_reg[0:STAGES-2];
  reg [SHIFT_W-1:0] shift_reg[0:STAGES-1];

  always @(posedge clk) begin
    a_re_reg <= in_a_re;
    a_im_reg <= in_a_im;
    b_re_reg <= in_b_re;
    b_im_reg <= in_b_im;
    conj_reg[0] <= in_conj;
    conj_reg[1] <= conj_reg[0];
    shift_reg[0] <= in_shift;
    shift_reg[1] <= shift_reg[0];
    shift_reg[2] <= shift_reg[1];
  end

  // Products
  reg signed [PROD_W-1:0] rr_reg;
  reg signed [PROD_W-1:0] ii_reg;
  reg signed [PROD_W-1:0] ri_reg;
  reg signed [PROD_W-1:0] ir_reg;

  always @(posedge clk) begin
    rr_reg <= a_re_reg * b_re_reg;
    ii_reg <= a_im_reg * b_im_reg;
    ri_reg <= a_re_reg * b_im_reg;
    ir_reg <= a_im_reg * b_re_reg;
  end

  // Complex sum
  wire signed [LANE_W-1:0] rr_wide = {{(LANE_W - PROD_W) {rr_reg[PROD_W-1]}}, rr_reg};
  wire signed [LANE_W-1:0] ii_wide = {{(LANE_W - PROD_W) {ii_reg[PROD_W-1]}}, ii_reg};
  wire signed [LANE_W-1:0] ri_wide = {{(LANE_W - PROD_W) {ri_reg[PROD_W-1]}}, ri_reg};
  wire signed [LANE_W-1:0] ir_wide = {{(LANE_W - PROD_W) {ir_reg[PROD_W-1]}}, ir_reg};
  reg [LANE_W-1:0] term_re_reg;
  reg [LANE_W-1:0] term_im_reg;

  always @(posedge clk) begin
    if (conj_reg[1]) begin
      term_re_reg <= rr_wide + ii_wide;
      term_im_reg <= ri_wide - ir_wide;
    end else begin
      term_re_reg <= rr_wide - ii_wide;
      term_im_reg <= ri_wide + ir_wide;
    end
  end

  // Rounding, ties away from zero
  function automatic [LANE_W-1:0] round_term;
    input [LANE_W-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg [LANE_W-1:0] biased;
    begin
      if (shift == SHIFT_NONE) begin
        round_term = value;
      end else if (shift >= SHIFT_LIMIT) begin
        round_term = {LANE_W{1'b0}};
      end else begin
        biased = value + ({{(LANE_W - 1) {1'b0}}, 1'b1} << (shift - 1'b1)) - {{(LANE_W - 1) {1'b0}}, value[LANE_W-1]};
        round_term = $signed(biased) >>> shift;
      end
    end
  endfunction

  reg [LANE_W-1:0] out_re_reg;
  reg [LANE_W-1:0] out_im_reg;

  always @(posedge clk) begin
    out_re_reg <= round_term(term_re_reg, shift_reg[STAGES-1]);
    out_im_reg <= round_term(term_im_reg, shift_reg[STAGES-1]);
  end

  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
