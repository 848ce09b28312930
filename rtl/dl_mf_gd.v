// G d0 of dl_mf, one dl_mf_gd_row per layer
//
// The rows take the G words a cycle ahead of d0 and return the real and
// imaginary sums 2 + (clog2(N) + 1) / 2 cycles after d0. The valid and tag
// travel beside them, and are also given one cycle ahead of the result so
// that dl_mf can read the context words that the result is combined with.
`include "dl_defs.vh"

module dl_mf_gd #(
    parameter N_LAYERS = 16,
    parameter SUM_W = `DL_MF_GD_W,
    parameter TAG_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [N_LAYERS*N_LAYERS*2*`DL_GZ_W-1:0] in_g_ahead,
    input wire [2*N_LAYERS*`DL_D_W-1:0] in_d,

    output wire ahead_valid,
    output wire [TAG_W-1:0] ahead_tag,
    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [2*N_LAYERS*SUM_W-1:0] out_gd
);

  localparam N = N_LAYERS;
  localparam G_W = N * 2 * `DL_GZ_W;
  localparam TREE_LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam CYCLES = 2 + (TREE_LEVELS + 1) / 2;

  // Rows
  genvar l;
  generate
    for (l = 0; l < N; l = l + 1) begin : g_row
      dl_mf_gd_row #(
          .N_LAYERS(N_LAYERS),
          .SUM_W(SUM_W)
      ) u_row (
          .clk(clk),
          .in_g_ahead(in_g_ahead[l*G_W+:G_W]),
          .in_d(in_d),
          .out_re(out_gd[l*SUM_W+:SUM_W]),
          .out_im(out_gd[(N+l)*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // Valid and tag, as deep as a row
  reg [CYCLES-1:0] valid_reg;
  reg [CYCLES*TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {CYCLES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[CYCLES-2:0], in_valid};
    end
    tag_reg <= {tag_reg[(CYCLES-1)*TAG_W-1:0], in_tag};
  end

  assign ahead_valid = valid_reg[CYCLES-2];
  assign ahead_tag = tag_reg[(CYCLES-2)*TAG_W+:TAG_W];
  assign out_valid = valid_reg[CYCLES-1];
  assign out_tag = tag_reg[(CYCLES-1)*TAG_W+:TAG_W];

endmodule
