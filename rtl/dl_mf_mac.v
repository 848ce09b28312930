// One complex product, a * b or conj(a) * b, of dl_mf_array and the dl_chan MACs
//
// The operands are registered on entry, then the four real products, then
// their combination into the real and imaginary parts. Every entry of an
// array is one instance, so synthesis maps this module once per operand
// width however large the array is.
`include "dl_defs.vh"

module dl_mf_mac #(
    parameter A_W   = `DL_GZ_W,
    parameter B_W   = `DL_MF_IQ_W,
    parameter SUM_W = `DL_MF_SUM_W
) (
    input wire clk,

    input wire conj,
    input wire signed [A_W-1:0] a_re,
    input wire signed [A_W-1:0] a_im,
    input wire signed [B_W-1:0] b_re,
    input wire signed [B_W-1:0] b_im,

    output wire [SUM_W-1:0] out_re,
    output wire [SUM_W-1:0] out_im
);

  localparam PROD_W = A_W + B_W;

  // Operands
  reg signed [A_W-1:0] a_re_reg;
  reg signed [A_W-1:0] a_im_reg;
  reg signed [B_W-1:0] b_re_reg;
  reg signed [B_W-1:0] b_im_reg;
  reg conj_in_reg;

  always @(posedge clk) begin
    a_re_reg <= a_re;
    a_im_reg <= a_im;
    b_re_reg <= b_re;
    b_im_reg <= b_im;
    conj_in_reg <= conj;
  end

  // Products
  reg signed [PROD_W-1:0] rr_reg;
  reg signed [PROD_W-1:0] ii_reg;
  reg signed [PROD_W-1:0] ri_reg;
  reg signed [PROD_W-1:0] ir_reg;
  reg conj_reg;

  always @(posedge clk) begin
    rr_reg   <= a_re_reg * b_re_reg;
    ii_reg   <= a_im_reg * b_im_reg;
    ri_reg   <= a_re_reg * b_im_reg;
    ir_reg   <= a_im_reg * b_re_reg;
    conj_reg <= conj_in_reg;
  end

  // Complex sum
  wire signed [SUM_W-1:0] rr_wide = {{(SUM_W - PROD_W) {rr_reg[PROD_W-1]}}, rr_reg};
  wire signed [SUM_W-1:0] ii_wide = {{(SUM_W - PROD_W) {ii_reg[PROD_W-1]}}, ii_reg};
  wire signed [SUM_W-1:0] ri_wide = {{(SUM_W - PROD_W) {ri_reg[PROD_W-1]}}, ri_reg};
  wire signed [SUM_W-1:0] ir_wide = {{(SUM_W - PROD_W) {ir_reg[PROD_W-1]}}, ir_reg};

  reg [SUM_W-1:0] re_reg;
  reg [SUM_W-1:0] im_reg;

  always @(posedge clk) begin
    if (conj_reg) begin
      re_reg <= rr_wide + ii_wide;
      im_reg <= ri_wide - ir_wide;
    end else begin
      re_reg <= rr_wide - ii_wide;
      im_reg <= ri_wide + ir_wide;
    end
  end

  assign out_re = re_reg;
  assign out_im = im_reg;

endmodule
