// One complex product lane of dl_chan, conj(a)*b or a*b, two stages
`include "dl_defs.vh"

module dl_chan_cmul #(
    parameter A_W   = 16,
    parameter B_W   = 16,
    parameter OUT_W = 40
) (
    input wire clk,

    input wire in_conj,
    input wire [A_W-1:0] in_a_re,
    input wire [A_W-1:0] in_a_im,
    input wire [B_W-1:0] in_b_re,
    input wire [B_W-1:0] in_b_im,

    output wire [OUT_W-1:0] out_re,
    output wire [OUT_W-1:0] out_im
);

  localparam PROD_W = A_W + B_W;

  // Products
  reg signed [PROD_W-1:0] rr_reg;
  reg signed [PROD_W-1:0] ii_reg;
  reg signed [PROD_W-1:0] ri_reg;
  reg signed [PROD_W-1:0] ir_reg;
  reg conj_reg;

  always @(posedge clk) begin
    rr_reg   <= $signed(in_a_re) * $signed(in_b_re);
    ii_reg   <= $signed(in_a_im) * $signed(in_b_im);
    ri_reg   <= $signed(in_a_re) * $signed(in_b_im);
    ir_reg   <= $signed(in_a_im) * $signed(in_b_re);
    conj_reg <= in_conj;
  end

  // Lane sum
  wire signed [OUT_W-1:0] rr = {{(OUT_W - PROD_W) {rr_reg[PROD_W-1]}}, rr_reg};
  wire signed [OUT_W-1:0] ii = {{(OUT_W - PROD_W) {ii_reg[PROD_W-1]}}, ii_reg};
  wire signed [OUT_W-1:0] ri = {{(OUT_W - PROD_W) {ri_reg[PROD_W-1]}}, ri_reg};
  wire signed [OUT_W-1:0] ir = {{(OUT_W - PROD_W) {ir_reg[PROD_W-1]}}, ir_reg};
  reg [OUT_W-1:0] re_reg;
  reg [OUT_W-1:0] im_reg;

  always @(posedge clk) begin
    if (conj_reg) begin
      re_reg <= rr + ii;
      im_reg <= ri - ir;
    end else begin
      re_reg <= rr - ii;
      im_reg <= ri + ir;
    end
  end

  assign out_re = re_reg;
  assign out_im = im_reg;

endmodule
