// One term of an A entry, conj(a)*b scaled by m_k and rounded, five stages
`include "dl_defs.vh"

module dl_chan_alane #(
    parameter L_W = 26,
    parameter SHIFT_W = 7,
    parameter ROUNDED_W = 56
) (
    input wire clk,

    input wire [L_W-1:0] in_a_re,
    input wire [L_W-1:0] in_a_im,
    input wire [L_W-1:0] in_b_re,
    input wire [L_W-1:0] in_b_im,
    input wire [`DL_RCP_W-1:0] in_scale,
    input wire [SHIFT_W-1:0] in_shift,

    output wire [ROUNDED_W-1:0] out_re,
    output wire [ROUNDED_W-1:0] out_im
);

  localparam M_W = `DL_RCP_W;
  localparam PROD_W = 2 * L_W;
  localparam TERM_W = PROD_W + 1;
  localparam SCALED_W = TERM_W + M_W + 1;
  localparam SCALE_STAGES = 3;
  localparam SHIFT_STAGES = 4;

  // Operands, with the scale and shift delayed to their stages
  reg signed [L_W-1:0] a_re_reg;
  reg signed [L_W-1:0] a_im_reg;
  reg signed [L_W-1:0] b_re_reg;
  reg signed [L_W-1:0] b_im_reg;
  reg [M_W-1:0] scale_reg[0:SCALE_STAGES-1];
  reg [SHIFT_W-1:0] shift_reg[0:SHIFT_STAGES-1];

  always @(posedge clk) begin
    a_re_reg <= in_a_re;
    a_im_reg <= in_a_im;
    b_re_reg <= in_b_re;
    b_im_reg <= in_b_im;
    scale_reg[0] <= in_scale;
    scale_reg[1] <= scale_reg[0];
    scale_reg[2] <= scale_reg[1];
    shift_reg[0] <= in_shift;
    shift_reg[1] <= shift_reg[0];
    shift_reg[2] <= shift_reg[1];
    shift_reg[3] <= shift_reg[2];
  end

  // rnd(v, s) for s >= 14; a rounded term stays below 2^53 in magnitude
  function automatic [ROUNDED_W-1:0] round_term;
    input [SCALED_W-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg [SCALED_W+1:0] biased;
    reg [SCALED_W+1:0] shifted;
    begin
      if (shift > SCALED_W) begin
        round_term = {ROUNDED_W{1'b0}};
      end else begin
        biased = {{2{value[SCALED_W-1]}}, value} + ({{(SCALED_W + 1) {1'b0}}, 1'b1} << (shift - 1'b1)) -
            {{(SCALED_W + 1) {1'b0}}, value[SCALED_W-1]};
        shifted = $signed(biased) >>> shift;
        round_term = shifted[ROUNDED_W-1:0];
      end
    end
  endfunction

  // Products, a * conj(b), scale, round
  reg signed [PROD_W-1:0] rr_reg;
  reg signed [PROD_W-1:0] ii_reg;
  reg signed [PROD_W-1:0] ri_reg;
  reg signed [PROD_W-1:0] ir_reg;
  reg signed [TERM_W-1:0] term_re_reg;
  reg signed [TERM_W-1:0] term_im_reg;
  reg [SCALED_W-1:0] scaled_re_reg;
  reg [SCALED_W-1:0] scaled_im_reg;
  reg [ROUNDED_W-1:0] rounded_re_reg;
  reg [ROUNDED_W-1:0] rounded_im_reg;

  wire signed [TERM_W-1:0] rr = {rr_reg[PROD_W-1], rr_reg};
  wire signed [TERM_W-1:0] ii = {ii_reg[PROD_W-1], ii_reg};
  wire signed [TERM_W-1:0] ri = {ri_reg[PROD_W-1], ri_reg};
  wire signed [TERM_W-1:0] ir = {ir_reg[PROD_W-1], ir_reg};
  wire signed [M_W:0] scale = {1'b0, scale_reg[SCALE_STAGES-1]};

  always @(posedge clk) begin
    rr_reg <= a_re_reg * b_re_reg;
    ii_reg <= a_im_reg * b_im_reg;
    ri_reg <= a_re_reg * b_im_reg;
    ir_reg <= a_im_reg * b_re_reg;
    term_re_reg <= rr + ii;
    term_im_reg <= ir - ri;
    scaled_re_reg <= term_re_reg * scale;
    scaled_im_reg <= term_im_reg * scale;
    rounded_re_reg <= round_term(scaled_re_reg, shift_reg[SHIFT_STAGES-1]);
    rounded_im_reg <= round_term(scaled_im_reg, shift_reg[SHIFT_STAGES-1]);
  end

  assign out_re = rounded_re_reg;
  assign out_im = rounded_im_reg;

endmodule
