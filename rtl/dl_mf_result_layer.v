// Results of one layer of the dl_mf array: matched filter, c~, x, slice and G_T x_T
//
// The layer registers its inputs on entry. In the next cycle the beat sum
// accumulates and is rescaled to c in G units with the layer's shift, and the
// A product is rescaled to x and sliced to the starting grid point. c, x, d0
// and G_T x_T are registered before they leave, and c~ for the A product is
// registered a cycle after c, so the layer fits its own port budgets as a
// hardened block. Both coordinates of the layer (real l and imaginary N + l)
// are handled here.
`include "dl_defs.vh"

module dl_mf_result_layer #(
    parameter SUM_W = `DL_MF_SUM_W
) (
    input wire clk,

    input wire [SUM_W-1:0] array_re,
    input wire [SUM_W-1:0] array_im,
    input wire beat,
    input wire accumulate,
    input wire [`DL_CHAN_C_EXP_W-1:0] c_shift,
    input wire [`DL_CHAN_C_EXP_W-1:0] c_exp,
    input wire [`DL_CHAN_XSHIFT_W-1:0] x_shift,
    input wire used,
    input wire searched,
    input wire [`DL_QM_W-1:0] qm,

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

  // Inputs
  // The layer has no reset. beat_reg follows the array's valid, which dl_mf
  // holds low through reset.
  reg [SUM_W-1:0] array_re_reg;
  reg [SUM_W-1:0] array_im_reg;
  reg beat_reg;
  reg accumulate_reg;
  reg [C_SHIFT_W-1:0] c_shift_reg;
  reg [C_EXP_W-1:0] c_exp_in_reg;
  reg [X_SHIFT_W-1:0] x_shift_reg;
  reg used_reg;
  reg searched_reg;
  reg [`DL_QM_W-1:0] qm_reg;

  always @(posedge clk) begin
    array_re_reg <= array_re;
    array_im_reg <= array_im;
    beat_reg <= beat;
    accumulate_reg <= accumulate;
    c_shift_reg <= c_shift;
    c_exp_in_reg <= c_exp;
    x_shift_reg <= x_shift;
    used_reg <= used;
    searched_reg <= searched;
    qm_reg <= qm;
  end

  wire [PAM_W-1:0] pam = (qm_reg == `DL_QM_QPSK) ? EDGE_QPSK : (qm_reg == `DL_QM_16QAM) ? EDGE_16QAM :
      (qm_reg == `DL_QM_64QAM) ? EDGE_64QAM : EDGE_256QAM;

  // Matched filter
  // Only one RE takes beats at a time and its results leave the array in
  // order, so one accumulator serves every context. A products and G_T x_T
  // results between two beats of an RE leave it alone.
  reg [SUM_W-1:0] sum_re_reg;
  reg [SUM_W-1:0] sum_im_reg;
  wire [SUM_W-1:0] sum_re_next = array_re_reg + (accumulate_reg ? sum_re_reg : {SUM_W{1'b0}});
  wire [SUM_W-1:0] sum_im_next = array_im_reg + (accumulate_reg ? sum_im_reg : {SUM_W{1'b0}});

  // c, with the exponent of c~ beside it
  // Rows of unused layers hold another block's H
  reg [C_W-1:0] c_re_reg;
  reg [C_W-1:0] c_im_reg;
  reg [C_EXP_W-1:0] c_exp_reg;

  always @(posedge clk) begin
    if (beat_reg) begin
      sum_re_reg <= sum_re_next;
      sum_im_reg <= sum_im_next;
      c_re_reg   <= used_reg ? rescale_c(sum_re_next, c_shift_reg) : {C_W{1'b0}};
      c_im_reg   <= used_reg ? rescale_c(sum_im_next, c_shift_reg) : {C_W{1'b0}};
      c_exp_reg  <= c_exp_in_reg;
    end
  end

  // c~
  reg [CT_W-1:0] ct_re_reg;
  reg [CT_W-1:0] ct_im_reg;

  always @(posedge clk) begin
    ct_re_reg <= scale_ct(c_re_reg, c_exp_reg);
    ct_im_reg <= scale_ct(c_im_reg, c_exp_reg);
  end

  assign c_re  = c_re_reg;
  assign c_im  = c_im_reg;
  assign ct_re = ct_re_reg;
  assign ct_im = ct_im_reg;

  // MMSE estimate, start point and G_T x_T
  wire [X_W-1:0] x_re_next = used_reg ? scale_x(array_re_reg, x_shift_reg) : {X_W{1'b0}};
  wire [X_W-1:0] x_im_next = used_reg ? scale_x(array_im_reg, x_shift_reg) : {X_W{1'b0}};
  reg  [X_W-1:0] x_re_reg;
  reg  [X_W-1:0] x_im_reg;
  reg  [D_W-1:0] d_re_reg;
  reg  [D_W-1:0] d_im_reg;
  reg  [Z_W-1:0] gtx_re_reg;
  reg  [Z_W-1:0] gtx_im_reg;

  always @(posedge clk) begin
    x_re_reg   <= x_re_next;
    x_im_reg   <= x_im_next;
    d_re_reg   <= searched_reg ? slice(x_re_next[SLICE_SHIFT+:D_W], pam) : {D_W{1'b0}};
    d_im_reg   <= searched_reg ? slice(x_im_next[SLICE_SHIFT+:D_W], pam) : {D_W{1'b0}};
    gtx_re_reg <= scale_gtx(array_re_reg);
    gtx_im_reg <= scale_gtx(array_im_reg);
  end

  assign x_re   = x_re_reg;
  assign x_im   = x_im_reg;
  assign d_re   = d_re_reg;
  assign d_im   = d_im_reg;
  assign gtx_re = gtx_re_reg;
  assign gtx_im = gtx_im_reg;

endmodule
