// Per-row results of the dl_mf array: matched filter, c~, x, slice and G_T x_T
//
// The matched filter sum of the beats is rescaled to G units with the
// layer's shift, and the A product is rescaled to x and sliced to the
// starting point. c~ for the A product is formed from a registered c.
`include "dl_defs.vh"

module dl_mf_result #(
    parameter N_LAYERS = 16,
    parameter SUM_W = 48
) (
    input wire [N_LAYERS*SUM_W-1:0] array_re,
    input wire [N_LAYERS*SUM_W-1:0] array_im,
    input wire accumulate,
    input wire [N_LAYERS*SUM_W-1:0] acc_re,
    input wire [N_LAYERS*SUM_W-1:0] acc_im,
    input wire [N_LAYERS*8-1:0] c_shift,
    input wire [2*N_LAYERS*`DL_C_W-1:0] c_in,
    input wire [N_LAYERS*8-1:0] c_exp_in,
    input wire [N_LAYERS*8-1:0] x_shift,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [`DL_LAYER_MASK_W-1:0] tp,
    input wire [`DL_QM_VEC_W-1:0] qm,

    output reg [N_LAYERS*SUM_W-1:0] beat_sum_re,
    output reg [N_LAYERS*SUM_W-1:0] beat_sum_im,
    output reg [2*N_LAYERS*`DL_C_W-1:0] c_next,
    output reg [N_LAYERS*32-1:0] ct_next,
    output reg [2*N_LAYERS*`DL_X_W-1:0] x_next,
    output reg [2*N_LAYERS*`DL_D_W-1:0] d_next,
    output reg [2*N_LAYERS*`DL_Z_W-1:0] gtx_next
);

  localparam N = N_LAYERS;
  localparam C_W = `DL_C_W;
  localparam X_W = `DL_X_W;
  localparam D_W = `DL_D_W;
  localparam Z_W = `DL_Z_W;
  localparam [C_W-1:0] C_MAX = {1'b0, {(C_W - 1) {1'b1}}};
  localparam [15:0] V16_MAX = 16'h7fff;

  integer k;

  // Rounding helpers
  function automatic [79:0] round_wide;
    input [79:0] value;
    input signed [8:0] shift;
    reg [80:0] biased;
    // The top bit of the shifted word is a sign copy
    reg [80:0] shifted;
    begin
      if (shift <= 0) begin
        round_wide = value << (-shift);
      end else if (shift > 9'sd78) begin
        round_wide = 80'd0;
      end else begin
        biased = {value[79], value} + ({{80{1'b0}}, 1'b1} << (shift - 1)) - {{80{1'b0}}, value[79]};
        shifted = $signed(biased) >>> shift;
        round_wide = shifted[79:0];
      end
    end
  endfunction

  // sat(rnd(v, k), limit) with the left shift saturating as well
  function automatic [C_W-1:0] rescale_c;
    input [SUM_W-1:0] value;
    input signed [7:0] shift;
    reg [79:0] wide;
    reg [79:0] scaled;
    begin
      wide = {{(80 - SUM_W) {value[SUM_W-1]}}, value};
      if ((shift < 0) && (wide != 80'd0) && ($signed(wide) > 0) && (-shift > 8'sd31)) begin
        scaled = {49'd0, C_MAX};
      end else if ((shift < 0) && ($signed(wide) < 0) && (-shift > 8'sd31)) begin
        scaled = -{49'd0, C_MAX};
      end else begin
        scaled = round_wide(wide, {shift[7], shift});
      end
      if ($signed(scaled) > $signed({49'd0, C_MAX})) begin
        rescale_c = C_MAX;
      end else if ($signed(scaled) < -$signed({49'd0, C_MAX})) begin
        rescale_c = -C_MAX;
      end else begin
        rescale_c = scaled[C_W-1:0];
      end
    end
  endfunction

  function automatic [15:0] sat16;
    input [79:0] value;
    begin
      if ($signed(value) > $signed({64'd0, V16_MAX})) begin
        sat16 = V16_MAX;
      end else if ($signed(value) < -$signed({64'd0, V16_MAX})) begin
        sat16 = -V16_MAX;
      end else begin
        sat16 = value[15:0];
      end
    end
  endfunction

  reg [79:0] wide_c;
  reg [79:0] wide_x;
  // G_T x_T / 2^10 stays far inside the width of z
  reg [79:0] gtx_wide;
  reg [D_W:0] slice;
  reg [3:0] pam;
  reg [1:0] qm_code;
  reg searched;

  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      beat_sum_re[k*SUM_W+:SUM_W] = array_re[k*SUM_W+:SUM_W] +
          (accumulate ? acc_re[k*SUM_W+:SUM_W] : {SUM_W{1'b0}});
      beat_sum_im[k*SUM_W+:SUM_W] = array_im[k*SUM_W+:SUM_W] +
          (accumulate ? acc_im[k*SUM_W+:SUM_W] : {SUM_W{1'b0}});
      // Rows of unused layers hold another block's H
      c_next[k*C_W+:C_W] = (k < layers) ?
          rescale_c(beat_sum_re[k*SUM_W+:SUM_W], c_shift[k*8+:8]) : {C_W{1'b0}};
      c_next[(N+k)*C_W+:C_W] = (k < layers) ?
          rescale_c(beat_sum_im[k*SUM_W+:SUM_W], c_shift[k*8+:8]) : {C_W{1'b0}};
      // c~ is formed a cycle later from the registered c
      wide_c = {{(80 - C_W - 10) {c_in[k*C_W+C_W-1]}}, c_in[k*C_W+:C_W], 10'd0};
      ct_next[k*32+:16] = sat16(round_wide(wide_c, {1'b0, c_exp_in[k*8+:8]}));
      wide_c = {{(80 - C_W - 10) {c_in[(N+k)*C_W+C_W-1]}}, c_in[(N+k)*C_W+:C_W], 10'd0};
      ct_next[k*32+16+:16] = sat16(round_wide(wide_c, {1'b0, c_exp_in[k*8+:8]}));
      wide_x = {{(80 - SUM_W) {array_re[k*SUM_W+SUM_W-1]}}, array_re[k*SUM_W+:SUM_W]};
      x_next[k*X_W+:X_W] = (k < layers) ?
          sat16(round_wide(wide_x, {x_shift[k*8+7], x_shift[k*8+:8]})) : 16'd0;
      wide_x = {{(80 - SUM_W) {array_im[k*SUM_W+SUM_W-1]}}, array_im[k*SUM_W+:SUM_W]};
      x_next[(N+k)*X_W+:X_W] = (k < layers) ?
          sat16(round_wide(wide_x, {x_shift[k*8+7], x_shift[k*8+:8]})) : 16'd0;
      wide_x = {{(80 - SUM_W) {array_re[k*SUM_W+SUM_W-1]}}, array_re[k*SUM_W+:SUM_W]};
      gtx_wide = round_wide(wide_x, 9'sd10);
      gtx_next[k*Z_W+:Z_W] = gtx_wide[Z_W-1:0];
      wide_x = {{(80 - SUM_W) {array_im[k*SUM_W+SUM_W-1]}}, array_im[k*SUM_W+:SUM_W]};
      gtx_wide = round_wide(wide_x, 9'sd10);
      gtx_next[(N+k)*Z_W+:Z_W] = gtx_wide[Z_W-1:0];
    end
    // Slice to the nearest odd grid point, clamped to the layer's grid
    for (k = 0; k < 2 * N; k = k + 1) begin
      qm_code = qm[2*(k%N)+:2];
      pam = (qm_code == `DL_QM_QPSK) ? 4'd1 : (qm_code == `DL_QM_16QAM) ? 4'd3 :
          (qm_code == `DL_QM_64QAM) ? 4'd7 : 4'd15;
      searched = ((k % N) < layers) && !tp[k%N];
      // 2 * (x >>> 11) + 1
      slice = {x_next[k*X_W+11+:D_W], 1'b1};
      if (!searched) begin
        d_next[k*D_W+:D_W] = {D_W{1'b0}};
      end else if ($signed(slice) > $signed({2'b00, pam})) begin
        d_next[k*D_W+:D_W] = {1'b0, pam};
      end else if ($signed(slice) < -$signed({2'b00, pam})) begin
        d_next[k*D_W+:D_W] = -{1'b0, pam};
      end else begin
        d_next[k*D_W+:D_W] = slice[D_W-1:0];
      end
    end
  end

endmodule
