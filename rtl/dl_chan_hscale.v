// One stream of the H column scaling in dl_chan_gram, registered on entry and exit
`include "dl_defs.vh"

module dl_chan_hscale #(
    parameter IQ_W = 16,
    parameter SCALE_W = 17,
    parameter SHIFT_W = 6,
    parameter HS_W = 16
) (
    input wire clk,

    input wire in_use,
    input wire [IQ_W-1:0] in_re,
    input wire [IQ_W-1:0] in_im,
    input wire [SCALE_W-1:0] in_scale,
    input wire [SHIFT_W-1:0] in_shift,

    output wire [HS_W-1:0] out_re,
    output wire [HS_W-1:0] out_im
);

  localparam PROD_W = IQ_W + SCALE_W + 2;
  localparam WIDE_W = IQ_W + 35;
  localparam [HS_W-1:0] HS_MAX = {1'b0, {(HS_W - 1) {1'b1}}};

  // Hs = sat(rnd(h * C, k), 2^15 - 1) with the column shift k
  function automatic [HS_W-1:0] scale_part;
    input signed [IQ_W-1:0] value;
    input signed [SHIFT_W-1:0] shift;
    input [SCALE_W-1:0] scale;
    reg signed [PROD_W-1:0] product;
    reg signed [WIDE_W-1:0] wide;
    reg signed [WIDE_W-1:0] rounded;
    reg [WIDE_W-1:0] biased;
    begin
      product = value * $signed({1'b0, scale});
      wide = {{(WIDE_W - PROD_W) {product[PROD_W-1]}}, product};
      if (shift <= 0) begin
        rounded = wide <<< (-shift);
      end else begin
        biased  = wide + ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (shift - 1)) - {{(WIDE_W - 1) {1'b0}}, wide[WIDE_W-1]};
        rounded = $signed(biased) >>> shift;
      end
      if (rounded > $signed({{(WIDE_W - HS_W) {1'b0}}, HS_MAX})) begin
        scale_part = HS_MAX;
      end else if (rounded < -$signed({{(WIDE_W - HS_W) {1'b0}}, HS_MAX})) begin
        scale_part = -HS_MAX;
      end else begin
        scale_part = rounded[HS_W-1:0];
      end
    end
  endfunction

  // The product, rounding and saturation take most of a cycle, so the H word
  // and the column's scale are registered first.
  reg use_reg;
  reg [IQ_W-1:0] in_re_reg;
  reg [IQ_W-1:0] in_im_reg;
  reg [SCALE_W-1:0] scale_reg;
  reg [SHIFT_W-1:0] shift_reg;

  always @(posedge clk) begin
    use_reg <= in_use;
    in_re_reg <= in_re;
    in_im_reg <= in_im;
    scale_reg <= in_scale;
    shift_reg <= in_shift;
  end

  reg [HS_W-1:0] re_reg;
  reg [HS_W-1:0] im_reg;

  always @(posedge clk) begin
    re_reg <= use_reg ? scale_part(in_re_reg, shift_reg, scale_reg) : {HS_W{1'b0}};
    im_reg <= use_reg ? scale_part(in_im_reg, shift_reg, scale_reg) : {HS_W{1'b0}};
  end

  assign out_re = re_reg;
  assign out_im = im_reg;

endmodule
