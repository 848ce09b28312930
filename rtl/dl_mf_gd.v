// G d0 of dl_mf with constellation multipliers
//
// Each entry of the complex G is multiplied by a small odd grid value by
// selecting shifted copies and negating, so no multiplier is needed. The
// real part of row l gives coordinate l and the imaginary part N + l.
`include "dl_defs.vh"

module dl_mf_gd #(
    parameter N_LAYERS = 16,
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [N_LAYERS*N_LAYERS*2*`DL_GZ_W-1:0] in_g,
    input wire [2*N_LAYERS*`DL_D_W-1:0] in_d,

    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [2*N_LAYERS*34-1:0] out_gd
);

  localparam N = N_LAYERS;
  localparam GZ_W = `DL_GZ_W;
  localparam D_W = `DL_D_W;
  localparam PROD_SUM_W = 34;
  localparam TERM_W = GZ_W + 5;

  // g * d for an odd d in -15..15 from shifted copies of g
  function automatic [TERM_W-1:0] grid_product;
    input [GZ_W-1:0] g;
    input [D_W-1:0] d;
    reg [TERM_W-1:0] wide;
    // Grid values stay within -15..15, so the top bit of the magnitude is clear
    reg [D_W-1:0] magnitude;
    reg [TERM_W-1:0] sum;
    begin
      wide = {{5{g[GZ_W-1]}}, g};
      magnitude = d[D_W-1] ? -d : d;
      sum = (magnitude[0] ? wide : {TERM_W{1'b0}}) + (magnitude[1] ? wide << 1 : {TERM_W{1'b0}}) +
          (magnitude[2] ? wide << 2 : {TERM_W{1'b0}}) + (magnitude[3] ? wide << 3 : {TERM_W{1'b0}});
      grid_product = d[D_W-1] ? -sum : sum;
    end
  endfunction

  reg [N*N*4*TERM_W-1:0] term_reg;
  reg term_valid_reg;
  reg [TAG_W-1:0] term_tag_reg;

  genvar l;
  genvar m;
  generate
    for (l = 0; l < N; l = l + 1) begin : g_row
      for (m = 0; m < N; m = m + 1) begin : g_entry
        localparam E = l * N + m;
        wire [GZ_W-1:0] g_re = in_g[E*2*GZ_W+:GZ_W];
        wire [GZ_W-1:0] g_im = in_g[E*2*GZ_W+GZ_W+:GZ_W];
        wire [ D_W-1:0] d_re = in_d[m*D_W+:D_W];
        wire [ D_W-1:0] d_im = in_d[(N+m)*D_W+:D_W];

        always @(posedge clk) begin
          term_reg[(E*4)*TERM_W+:TERM_W]   <= grid_product(g_re, d_re);
          term_reg[(E*4+1)*TERM_W+:TERM_W] <= grid_product(g_im, d_im);
          term_reg[(E*4+2)*TERM_W+:TERM_W] <= grid_product(g_re, d_im);
          term_reg[(E*4+3)*TERM_W+:TERM_W] <= grid_product(g_im, d_re);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= in_valid;
    end
    term_tag_reg <= in_tag;
  end

  // Entries g d, then row sums: re = sum(g_re d_re - g_im d_im), im = sum(g_re d_im + g_im d_re)
  reg [2*N*N*PROD_SUM_W-1:0] entry_reg;
  reg entry_valid_reg;
  reg [TAG_W-1:0] entry_tag_reg;
  integer r;
  integer k;

  function automatic [PROD_SUM_W-1:0] widen;
    input [TERM_W-1:0] value;
    begin
      widen = {{(PROD_SUM_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= term_valid_reg;
    end
    entry_tag_reg <= term_tag_reg;
    for (r = 0; r < N; r = r + 1) begin
      for (k = 0; k < N; k = k + 1) begin
        entry_reg[(r*N+k)*PROD_SUM_W+:PROD_SUM_W] <= widen(
            term_reg[((r*N+k)*4)*TERM_W+:TERM_W]
        ) - widen(
            term_reg[((r*N+k)*4+1)*TERM_W+:TERM_W]
        );
        entry_reg[((N+r)*N+k)*PROD_SUM_W+:PROD_SUM_W] <= widen(
            term_reg[((r*N+k)*4+2)*TERM_W+:TERM_W]
        ) + widen(
            term_reg[((r*N+k)*4+3)*TERM_W+:TERM_W]
        );
      end
    end
  end

  wire gd_valid;
  wire [TAG_W-1:0] gd_tag;
  wire [2*N*PROD_SUM_W-1:0] gd_sum;

  dl_chan_tree #(
      .LANES(2 * N),
      .TERMS(N),
      .W(PROD_SUM_W),
      .TAG_W(TAG_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(entry_valid_reg),
      .in_tag(entry_tag_reg),
      .in_terms(entry_reg),
      .out_valid(gd_valid),
      .out_tag(gd_tag),
      .out_sum(gd_sum)
  );

  assign out_valid = gd_valid;
  assign out_tag = gd_tag;
  assign out_gd = gd_sum;

endmodule
