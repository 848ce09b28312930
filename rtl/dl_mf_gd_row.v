// One row of G d0 in dl_mf_gd
//
// Each entry of the complex row of G is multiplied by a small odd grid value
// by selecting shifted copies and negating, so no multiplier is needed. The
// entries are summed in a pipelined tree, the real part giving coordinate l
// and the imaginary part coordinate N + l.
`include "dl_defs.vh"

module dl_mf_gd_row #(
    parameter N_LAYERS = 16,
    parameter SUM_W = `DL_MF_GD_W
) (
    input wire clk,

    input wire [N_LAYERS*2*`DL_GZ_W-1:0] in_g,
    input wire [ 2*N_LAYERS*`DL_D_W-1:0] in_d,

    output wire [SUM_W-1:0] out_re,
    output wire [SUM_W-1:0] out_im
);

  localparam N = N_LAYERS;
  localparam GZ_W = `DL_GZ_W;
  localparam D_W = `DL_D_W;
  localparam TERM_W = GZ_W + D_W;

  // g * d for an odd d in -15..15 from shifted copies of g, in ones'
  // complement when d is negative. The carry that completes the negation is
  // added with the entry sums a cycle later, because a carry chain here does
  // not fit behind the input budget.
  function automatic [TERM_W-1:0] grid_product;
    input [GZ_W-1:0] g;
    input [D_W-1:0] d;
    reg [TERM_W-1:0] wide;
    // Grid values stay within -15..15, so the top bit of the magnitude is clear
    reg [D_W-1:0] magnitude;
    reg [TERM_W-1:0] sum;
    begin
      wide = {{D_W{g[GZ_W-1]}}, g};
      magnitude = d[D_W-1] ? -d : d;
      sum = (magnitude[0] ? wide : {TERM_W{1'b0}}) + (magnitude[1] ? wide << 1 : {TERM_W{1'b0}}) +
          (magnitude[2] ? wide << 2 : {TERM_W{1'b0}}) + (magnitude[3] ? wide << 3 : {TERM_W{1'b0}});
      grid_product = sum ^ {TERM_W{d[D_W-1]}};
    end
  endfunction

  function automatic [SUM_W-1:0] widen;
    input [TERM_W-1:0] value;
    begin
      widen = {{(SUM_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  function automatic [SUM_W-1:0] carry;
    input negative;
    begin
      carry = {{(SUM_W - 1) {1'b0}}, negative};
    end
  endfunction

  // Products, then entries re = g_re d_re - g_im d_im and im = g_re d_im + g_im d_re
  wire [2*N*SUM_W-1:0] entry;

  genvar m;
  generate
    for (m = 0; m < N; m = m + 1) begin : g_entry
      wire [GZ_W-1:0] g_re = in_g[m*2*GZ_W+:GZ_W];
      wire [GZ_W-1:0] g_im = in_g[m*2*GZ_W+GZ_W+:GZ_W];
      wire [D_W-1:0] d_re = in_d[m*D_W+:D_W];
      wire [D_W-1:0] d_im = in_d[(N+m)*D_W+:D_W];
      reg [TERM_W-1:0] rr_reg;
      reg [TERM_W-1:0] ii_reg;
      reg [TERM_W-1:0] ri_reg;
      reg [TERM_W-1:0] ir_reg;
      reg re_negative_reg;
      reg im_negative_reg;
      reg [SUM_W-1:0] re_reg;
      reg [SUM_W-1:0] im_reg;

      always @(posedge clk) begin
        rr_reg <= grid_product(g_re, d_re);
        ii_reg <= grid_product(g_im, d_im);
        ri_reg <= grid_product(g_re, d_im);
        ir_reg <= grid_product(g_im, d_re);
        re_negative_reg <= d_re[D_W-1];
        im_negative_reg <= d_im[D_W-1];
        re_reg <= widen(rr_reg) + carry(re_negative_reg) - widen(ii_reg) - carry(im_negative_reg);
        im_reg <= widen(ri_reg) + carry(im_negative_reg) + widen(ir_reg) + carry(re_negative_reg);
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
