// Results of one layer of the dl_mf array: matched filter, c~, x, slice and G_T x_T
//
// The beat sum is rescaled to c in G units with the layer's shift, and the A
// product is rescaled to x and sliced to the starting grid point. c~ for the
// A product is formed from the registered c. Both coordinates of the layer
// (real l and imaginary N + l) are handled here.
`include "dl_defs.vh"

module dl_mf_result_layer #(
    parameter SUM_W = 48
) (
    input wire [SUM_W-1:0] array_re,
    input wire [SUM_W-1:0] array_im,
    input wire accumulate,
    input wire [SUM_W-1:0] acc_re,
    input wire [SUM_W-1:0] acc_im,
    input wire [`DL_CHAN_C_EXP_W-1:0] c_shift,
    input wire [`DL_C_W-1:0] c_in_re,
    input wire [`DL_C_W-1:0] c_in_im,
    input wire [`DL_CHAN_C_EXP_W-1:0] c_exp_in,
    input wire [`DL_CHAN_XSHIFT_W-1:0] x_shift,
    input wire used,
    input wire searched,
    input wire [`DL_QM_W-1:0] qm,

    output wire [SUM_W-1:0] beat_sum_re,
    output wire [SUM_W-1:0] beat_sum_im,
    output wire [`DL_C_W-1:0] c_re,
    output wire [`DL_C_W-1:0] c_im,
    output wire [`DL_MF_CT_W-1:0] ct_re,
    output wire [`DL_MF_CT_W-1:0] ct_im,
    output wire [`DL_X_W-1:0] x_re,
    output wire [`DL_X_W-1:0] x_im,
    output wire [`DL_D_W-1:0] d_re,
    output wire [`DL_D_W-1:0] d_im,
    output wire [`DL_Z_W-1:0] gtx_re,
    output wire [`DL_Z_W-1:0] gtx_im
);

  localparam C_W = `DL_C_W;
  localparam X_W = `DL_X_W;
  localparam D_W = `DL_D_W;
  localparam Z_W = `DL_Z_W;
  localparam CT_W = `DL_MF_CT_W;
  localparam CT_FRAC = `DL_MF_CT_FRAC;
  localparam C_SHIFT_W = `DL_CHAN_C_EXP_W;
  localparam C_EXP_W = `DL_CHAN_C_EXP_W;
  localparam X_SHIFT_W = `DL_CHAN_XSHIFT_W;
  localparam PAM_W = `DL_COORD_BITS;
  localparam [C_W-1:0] C_MAX = {1'b0, {(C_W - 1) {1'b1}}};
  localparam [CT_W-1:0] WORD_MAX = {1'b0, {(CT_W - 1) {1'b1}}};

  // Rounding works on a wide word with a signed shift one bit wider than the stored shifts
  localparam WIDE_W = 80;
  localparam SHIFT_W = C_SHIFT_W + 1;
  localparam signed [SHIFT_W-1:0] MAX_ROUND_SHIFT = WIDE_W - 2;
  localparam signed [SHIFT_W-1:0] GTX_SHIFT = `DL_X_FRAC;
  localparam signed [C_SHIFT_W-1:0] MAX_LEFT_SHIFT = C_W;

  // The slice takes x in units of two grid steps
  localparam SLICE_SHIFT = `DL_X_FRAC + 1;
  localparam [PAM_W-1:0] EDGE_QPSK = 1, EDGE_16QAM = 3, EDGE_64QAM = 7, EDGE_256QAM = 15;

  // Rounding helpers
  function automatic [WIDE_W-1:0] round_wide;
    input [WIDE_W-1:0] value;
    input signed [SHIFT_W-1:0] shift;
    reg [WIDE_W:0] biased;
    // The top bit of the shifted word is a sign copy
    reg [WIDE_W:0] shifted;
    begin
      if (shift <= 0) begin
        round_wide = value << (-shift);
      end else if (shift > MAX_ROUND_SHIFT) begin
        round_wide = {WIDE_W{1'b0}};
      end else begin
        biased = {value[WIDE_W-1], value} + ({{WIDE_W{1'b0}}, 1'b1} << (shift - 1)) -
            {{WIDE_W{1'b0}}, value[WIDE_W-1]};
        shifted = $signed(biased) >>> shift;
        round_wide = shifted[WIDE_W-1:0];
      end
    end
  endfunction

  // sat(rnd(v, k), limit) with the left shift saturating as well
  function automatic [C_W-1:0] rescale_c;
    input [SUM_W-1:0] value;
    input signed [C_SHIFT_W-1:0] shift;
    reg [WIDE_W-1:0] wide;
    reg [WIDE_W-1:0] scaled;
    begin
      wide = {{(WIDE_W - SUM_W) {value[SUM_W-1]}}, value};
      if ((shift < 0) && (wide != {WIDE_W{1'b0}}) && ($signed(
              wide
          ) > 0) && (-shift > MAX_LEFT_SHIFT)) begin
        scaled = {{(WIDE_W - C_W) {1'b0}}, C_MAX};
      end else if ((shift < 0) && ($signed(wide) < 0) && (-shift > MAX_LEFT_SHIFT)) begin
        scaled = -{{(WIDE_W - C_W) {1'b0}}, C_MAX};
      end else begin
        scaled = round_wide(wide, {shift[C_SHIFT_W-1], shift});
      end
      if ($signed(scaled) > $signed({{(WIDE_W - C_W) {1'b0}}, C_MAX})) begin
        rescale_c = C_MAX;
      end else if ($signed(scaled) < -$signed({{(WIDE_W - C_W) {1'b0}}, C_MAX})) begin
        rescale_c = -C_MAX;
      end else begin
        rescale_c = scaled[C_W-1:0];
      end
    end
  endfunction

  // Saturation of c~ and x, which share the 16-bit word
  function automatic [CT_W-1:0] saturate_word;
    input [WIDE_W-1:0] value;
    begin
      if ($signed(value) > $signed({{(WIDE_W - CT_W) {1'b0}}, WORD_MAX})) begin
        saturate_word = WORD_MAX;
      end else if ($signed(value) < -$signed({{(WIDE_W - CT_W) {1'b0}}, WORD_MAX})) begin
        saturate_word = -WORD_MAX;
      end else begin
        saturate_word = value[CT_W-1:0];
      end
    end
  endfunction

  // c~ from the registered c, 10 fraction bits
  function automatic [CT_W-1:0] scale_ct;
    input [C_W-1:0] c;
    input [C_EXP_W-1:0] exponent;
    begin
      scale_ct = saturate_word(round_wide({{(WIDE_W - C_W - CT_FRAC) {c[C_W-1]}}, c,
                                           {CT_FRAC{1'b0}}}, {1'b0, exponent}));
    end
  endfunction

  function automatic [X_W-1:0] scale_x;
    input [SUM_W-1:0] value;
    input [X_SHIFT_W-1:0] shift;
    begin
      scale_x = saturate_word(
          round_wide({{(WIDE_W - SUM_W) {value[SUM_W-1]}}, value}, {shift[X_SHIFT_W-1], shift}));
    end
  endfunction

  // G_T x_T / 2^10 stays far inside the width of z
  function automatic [Z_W-1:0] scale_gtx;
    input [SUM_W-1:0] value;
    reg [WIDE_W-1:0] gtx_wide;
    begin
      gtx_wide  = round_wide({{(WIDE_W - SUM_W) {value[SUM_W-1]}}, value}, GTX_SHIFT);
      scale_gtx = gtx_wide[Z_W-1:0];
    end
  endfunction

  // Slice to the nearest odd grid point, 2 * (x >>> 11) + 1, clamped to the layer's grid
  function automatic [D_W-1:0] slice;
    input [D_W-1:0] x_whole;
    input [PAM_W-1:0] edge_point;
    reg [D_W:0] point;
    begin
      point = {x_whole, 1'b1};
      if ($signed(point) > $signed({{(D_W + 1 - PAM_W) {1'b0}}, edge_point})) begin
        slice = {{(D_W - PAM_W) {1'b0}}, edge_point};
      end else if ($signed(point) < -$signed({{(D_W + 1 - PAM_W) {1'b0}}, edge_point})) begin
        slice = -{{(D_W - PAM_W) {1'b0}}, edge_point};
      end else begin
        slice = point[D_W-1:0];
      end
    end
  endfunction

  wire [PAM_W-1:0] pam = (qm == `DL_QM_QPSK) ? EDGE_QPSK : (qm == `DL_QM_16QAM) ? EDGE_16QAM :
      (qm == `DL_QM_64QAM) ? EDGE_64QAM : EDGE_256QAM;

  // Matched filter and c
  assign beat_sum_re = array_re + (accumulate ? acc_re : {SUM_W{1'b0}});
  assign beat_sum_im = array_im + (accumulate ? acc_im : {SUM_W{1'b0}});

  // Rows of unused layers hold another block's H
  assign c_re = used ? rescale_c(beat_sum_re, c_shift) : {C_W{1'b0}};
  assign c_im = used ? rescale_c(beat_sum_im, c_shift) : {C_W{1'b0}};
  assign ct_re = scale_ct(c_in_re, c_exp_in);
  assign ct_im = scale_ct(c_in_im, c_exp_in);

  // MMSE estimate and start point
  assign x_re = used ? scale_x(array_re, x_shift) : {X_W{1'b0}};
  assign x_im = used ? scale_x(array_im, x_shift) : {X_W{1'b0}};
  assign d_re = searched ? slice(x_re[SLICE_SHIFT+:D_W], pam) : {D_W{1'b0}};
  assign d_im = searched ? slice(x_im[SLICE_SHIFT+:D_W], pam) : {D_W{1'b0}};

  // G_T x_T
  assign gtx_re = scale_gtx(array_re);
  assign gtx_im = scale_gtx(array_im);

endmodule
