// One entry of an A row in dl_chan_layer: scaled by 2^c_exp, then normalized to the row's peak
//
// The entry is scaled on entry and its magnitude is registered for the row
// peak, which the parent forms from every entry. The parent hands back the
// row shift unregistered, and we register it here, so both the peak and the
// shift cross the block edge straight from or into a flop.
`include "dl_defs.vh"

module dl_chan_anorm #(
    parameter A_W = 48,
    parameter B_W = 80,
    parameter OUT_W = 16
) (
    input wire clk,

    input wire keep,
    input wire [A_W-1:0] in_re,
    input wire [A_W-1:0] in_im,
    input wire [`DL_CHAN_C_EXP_W-1:0] c_exp,
    input wire used,
    input wire [`DL_CHAN_XSHIFT_W-1:0] row_shift,

    output wire [B_W-1:0] peak_bits,
    output wire [OUT_W-1:0] out_re,
    output wire [OUT_W-1:0] out_im
);

  localparam XSHIFT_W = `DL_CHAN_XSHIFT_W;
  localparam [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};

  // Stage 1, scaled entry
  reg [B_W-1:0] s1_re_reg;
  reg [B_W-1:0] s1_im_reg;

  always @(posedge clk) begin
    if (keep) begin
      s1_re_reg <= {{(B_W - A_W) {in_re[A_W-1]}}, in_re} << c_exp;
      s1_im_reg <= {{(B_W - A_W) {in_im[A_W-1]}}, in_im} << c_exp;
    end else begin
      s1_re_reg <= {B_W{1'b0}};
      s1_im_reg <= {B_W{1'b0}};
    end
  end

  // Stage 2, magnitudes for the row peak
  wire [B_W-1:0] magnitude_re = s1_re_reg[B_W-1] ? -s1_re_reg : s1_re_reg;
  wire [B_W-1:0] magnitude_im = s1_im_reg[B_W-1] ? -s1_im_reg : s1_im_reg;

  reg [B_W-1:0] peak_reg;
  reg [B_W-1:0] s2_re_reg;
  reg [B_W-1:0] s2_im_reg;

  always @(posedge clk) begin
    peak_reg  <= magnitude_re | magnitude_im;
    s2_re_reg <= s1_re_reg;
    s2_im_reg <= s1_im_reg;
  end

  assign peak_bits = peak_reg;

  // Stage 3, the row shift
  reg signed [XSHIFT_W-1:0] row_shift_reg;
  reg [B_W-1:0] s3_re_reg;
  reg [B_W-1:0] s3_im_reg;

  always @(posedge clk) begin
    row_shift_reg <= row_shift;
    s3_re_reg <= s2_re_reg;
    s3_im_reg <= s2_im_reg;
  end

  // Stage 4, sat(rnd(b, shift), 2^15 - 1)
  function automatic [OUT_W-1:0] normalize;
    input [B_W-1:0] value;
    input signed [XSHIFT_W-1:0] shift;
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

  reg [OUT_W-1:0] out_re_reg;
  reg [OUT_W-1:0] out_im_reg;

  always @(posedge clk) begin
    out_re_reg <= used ? normalize(s3_re_reg, row_shift_reg) : {OUT_W{1'b0}};
    out_im_reg <= used ? normalize(s3_im_reg, row_shift_reg) : {OUT_W{1'b0}};
  end

  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
