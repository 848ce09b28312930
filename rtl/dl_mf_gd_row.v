// One row of G d0 in dl_mf_gd
//
// Each entry of the complex row of G is multiplied by a small grid value by
// selecting multiples of it and negating, so no multiplier is needed. The G
// words come a cycle ahead of d0 and are registered on entry. The entries are
// summed in a pipelined tree, the real part giving coordinate l and the
// imaginary part coordinate N + l.
`include "dl_defs.vh"

module dl_mf_gd_row #(
    parameter N_LAYERS = 16,
    parameter SUM_W = `DL_MF_GD_W
) (
    input wire clk,

    input wire [N_LAYERS*2*`DL_GZ_W-1:0] in_g_ahead,
    input wire [ 2*N_LAYERS*`DL_D_W-1:0] in_d,

    output wire [SUM_W-1:0] out_re,
    output wire [SUM_W-1:0] out_im
);

  localparam N = N_LAYERS;
  localparam GZ_W = `DL_GZ_W;
  localparam D_W = `DL_D_W;
  localparam TERM_W = GZ_W + D_W;

  // Picks for g * d with d in -15..15, as two terms that add up to g |d|, in
  // ones' complement when d is negative. The low two bits of the magnitude
  // pick 0, g, 2g or 3g and the high two 0, 4g, 8g or 12g. The terms are
  // added with the entry sums a cycle later, because an adder behind the pick
  // does not fit in the input budget. Grid values stay within -15..15, so the
  // top bit of the magnitude is clear.
  function automatic [TERM_W-1:0] low_pick;
    input [TERM_W-1:0] one;
    input [TERM_W-1:0] three;
    input [D_W-1:0] d;
    reg [D_W-1:0] magnitude;
    reg [TERM_W-1:0] pick;
    begin
      magnitude = d[D_W-1] ? -d : d;
      case (magnitude[1:0])
        2'd0: pick = {TERM_W{1'b0}};
        2'd1: pick = one;
        2'd2: pick = one << 1;
        default: pick = three;
      endcase
      low_pick = pick ^ {TERM_W{d[D_W-1]}};
    end
  endfunction

  function automatic [TERM_W-1:0] high_pick;
    input [TERM_W-1:0] one;
    input [TERM_W-1:0] three;
    input [D_W-1:0] d;
    reg [D_W-1:0] magnitude;
    reg [TERM_W-1:0] pick;
    begin
      magnitude = d[D_W-1] ? -d : d;
      case (magnitude[3:2])
        2'd0: pick = {TERM_W{1'b0}};
        2'd1: pick = one << 2;
        2'd2: pick = one << 3;
        default: pick = three << 2;
      endcase
      high_pick = pick ^ {TERM_W{d[D_W-1]}};
    end
  endfunction

  function automatic [SUM_W-1:0] widen;
    input [TERM_W-1:0] value;
    begin
      widen = {{(SUM_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  // Two ones' complement terms of a negative product need 2 to complete it
  function automatic [SUM_W-1:0] carry;
    input negative;
    begin
      carry = {{(SUM_W - 2) {1'b0}}, negative, 1'b0};
    end
  endfunction

  // G words
  reg [N*2*GZ_W-1:0] g_reg;

  always @(posedge clk) begin
    g_reg <= in_g_ahead;
  end

  // Products, then entries re = g_re d_re - g_im d_im and im = g_re d_im + g_im d_re
  wire [2*N*SUM_W-1:0] entry;

  genvar m;
  generate
    for (m = 0; m < N; m = m + 1) begin : g_entry
      wire [GZ_W-1:0] g_re = g_reg[m*2*GZ_W+:GZ_W];
      wire [GZ_W-1:0] g_im = g_reg[m*2*GZ_W+GZ_W+:GZ_W];
      wire [TERM_W-1:0] re_one = {{D_W{g_re[GZ_W-1]}}, g_re};
      wire [TERM_W-1:0] im_one = {{D_W{g_im[GZ_W-1]}}, g_im};
      wire [TERM_W-1:0] re_three = re_one + (re_one << 1);
      wire [TERM_W-1:0] im_three = im_one + (im_one << 1);
      wire [D_W-1:0] d_re = in_d[m*D_W+:D_W];
      wire [D_W-1:0] d_im = in_d[(N+m)*D_W+:D_W];
      reg [TERM_W-1:0] rr_low_reg;
      reg [TERM_W-1:0] rr_high_reg;
      reg [TERM_W-1:0] ii_low_reg;
      reg [TERM_W-1:0] ii_high_reg;
      reg [TERM_W-1:0] ri_low_reg;
      reg [TERM_W-1:0] ri_high_reg;
      reg [TERM_W-1:0] ir_low_reg;
      reg [TERM_W-1:0] ir_high_reg;
      reg re_negative_reg;
      reg im_negative_reg;
      reg [SUM_W-1:0] re_reg;
      reg [SUM_W-1:0] im_reg;

      always @(posedge clk) begin
        rr_low_reg <= low_pick(re_one, re_three, d_re);
        rr_high_reg <= high_pick(re_one, re_three, d_re);
        ii_low_reg <= low_pick(im_one, im_three, d_im);
        ii_high_reg <= high_pick(im_one, im_three, d_im);
        ri_low_reg <= low_pick(re_one, re_three, d_im);
        ri_high_reg <= high_pick(re_one, re_three, d_im);
        ir_low_reg <= low_pick(im_one, im_three, d_re);
        ir_high_reg <= high_pick(im_one, im_three, d_re);
        re_negative_reg <= d_re[D_W-1];
        im_negative_reg <= d_im[D_W-1];
        re_reg <= widen(
            rr_low_reg
        ) + widen(
            rr_high_reg
        ) + carry(
            re_negative_reg
        ) - widen(
            ii_low_reg
        ) - widen(
            ii_high_reg
        ) - carry(
            im_negative_reg
        );
        im_reg <= widen(
            ri_low_reg
        ) + widen(
            ri_high_reg
        ) + carry(
            im_negative_reg
        ) + widen(
            ir_low_reg
        ) + widen(
            ir_high_reg
        ) + carry(
            re_negative_reg
        );
      end

      assign entry[m*SUM_W+:SUM_W] = re_reg;
      assign entry[(N+m)*SUM_W+:SUM_W] = im_reg;
    end
  endgenerate

  // Row sums
  wire [2*SUM_W-1:0] row_sum;

  dl_sum_tree #(
      .LANES(2),
      .TERMS(N),
      .W(SUM_W)
  ) u_tree (
      .clk(clk),
      .in_terms(entry),
      .out_sum(row_sum)
  );

  assign out_re = row_sum[SUM_W-1:0];
  assign out_im = row_sum[2*SUM_W-1:SUM_W];

endmodule
