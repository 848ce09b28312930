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
    input wire [7:0] c_shift,
    input wire [`DL_C_W-1:0] c_in_re,
    input wire [`DL_C_W-1:0] c_in_im,
    input wire [7:0] c_exp_in,
    input wire [7:0] x_shift,
    input wire used,
    input wire searched,
    input wire [1:0] qm,

    output wire [SUM_W-1:0] beat_sum_re,
    output wire [SUM_W-1:0] beat_sum_im,
    output wire [`DL_C_W-1:0] c_re,
    output wire [`DL_C_W-1:0] c_im,
    output wire [15:0] ct_re,
    output wire [15:0] ct_im,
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
  localparam [C_W-1:0] C_MAX = {1'b0, {(C_W - 1) {1'b1}}};
  localparam [15:0] V16_MAX = 16'h7fff;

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

  // c~ from the registered c, 10 fraction bits
  function automatic [15:0] scale_ct;
    input [C_W-1:0] c;
    input [7:0] exponent;
    begin
      scale_ct = sat16(round_wide({{(80 - C_W - 10) {c[C_W-1]}}, c, 10'd0}, {1'b0, exponent}));
    end
  endfunction

  function automatic [X_W-1:0] scale_x;
    input [SUM_W-1:0] value;
    input [7:0] shift;
    begin
      scale_x = sat16(round_wide({{(80 - SUM_W) {value[SUM_W-1]}}, value}, {shift[7], shift}));
    end
  endfunction

  // G_T x_T / 2^10 stays far inside the width of z
  function automatic [Z_W-1:0] scale_gtx;
    input [SUM_W-1:0] value;
    reg [79:0] gtx_wide;
    begin
      gtx_wide  = round_wide({{(80 - SUM_W) {value[SUM_W-1]}}, value}, 9'sd10);
      scale_gtx = gtx_wide[Z_W-1:0];
    end
  endfunction

  // Slice to the nearest odd grid point, 2 * (x >>> 11) + 1, clamped to the layer's grid
  function automatic [D_W-1:0] slice;
    input [D_W-1:0] x_whole;
    input [3:0] edge_point;
    reg [D_W:0] point;
    begin
      point = {x_whole, 1'b1};
      if ($signed(point) > $signed({2'b00, edge_point})) begin
        slice = {1'b0, edge_point};
      end else if ($signed(point) < -$signed({2'b00, edge_point})) begin
        slice = -{1'b0, edge_point};
      end else begin
        slice = point[D_W-1:0];
      end
    end
  endfunction

  wire [3:0] pam = (qm == `DL_QM_QPSK) ? 4'd1 : (qm == `DL_QM_16QAM) ? 4'd3 :
      (qm == `DL_QM_64QAM) ? 4'd7 : 4'd15;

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
  assign d_re = searched ? slice(x_re[11+:D_W], pam) : {D_W{1'b0}};
  assign d_im = searched ? slice(x_im[11+:D_W], pam) : {D_W{1'b0}};

  // G_T x_T
  assign gtx_re = scale_gtx(array_re);
  assign gtx_im = scale_gtx(array_im);

endmodule
