// Complex MAC array of dl_mf
//
// ROWS rows of COLS complex products a[r][c] * b[c] (or conj(a) * b), each
// summed by its row's pipelined tree. The same array serves the matched filter
// (conj(Hs) y), the A product and the G_T x_T product. Every row is one
// dl_mf_row with its own operand registers, and the valid and tag travel
// beside them here. A result leaves 3 + (clog2(COLS) + 1) / 2 cycles after
// its operands, five with 16 columns.
`include "dl_defs.vh"

module dl_mf_array #(
    parameter N_LAYERS = 16,
    parameter ROWS = 16,
    parameter COLS = 16,
    parameter A_W = 24,
    parameter B_W = 16,
    parameter SUM_W = 48,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [`DL_MF_OPS-1:0] sel_ahead,
    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [ROWS*COLS*2*`DL_HS_W-1:0] in_h,
    input wire [ROWS*N_LAYERS*2*`DL_A_W-1:0] in_a,
    input wire [ROWS*N_LAYERS*2*`DL_GZ_W-1:0] in_g,
    input wire [COLS*B_W-1:0] in_b_re,
    input wire [COLS*B_W-1:0] in_b_im,

    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [ROWS*SUM_W-1:0] out_re,
    output wire [ROWS*SUM_W-1:0] out_im
);

  localparam N = N_LAYERS;
  localparam H_ROW_W = COLS * 2 * `DL_HS_W;
  localparam A_ROW_W = N * 2 * `DL_A_W;
  localparam G_W = N * 2 * `DL_GZ_W;
  localparam TREE_LEVELS = (COLS > 1) ? $clog2(COLS) : 1;
  localparam CYCLES = 3 + (TREE_LEVELS + 1) / 2;

  // Rows
  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      dl_mf_row #(
          .N_LAYERS(N_LAYERS),
          .COLS(COLS),
          .A_W(A_W),
          .B_W(B_W),
          .SUM_W(SUM_W)
      ) u_row (
          .clk(clk),
          .sel_ahead(sel_ahead),
          .in_h(in_h[r*H_ROW_W+:H_ROW_W]),
          .in_a(in_a[r*A_ROW_W+:A_ROW_W]),
          .in_g(in_g[r*G_W+:G_W]),
          .in_b_re(in_b_re),
          .in_b_im(in_b_im),
          .out_re(out_re[r*SUM_W+:SUM_W]),
          .out_im(out_im[r*SUM_W+:SUM_W])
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

  assign out_valid = valid_reg[CYCLES-1];
  assign out_tag   = tag_reg[(CYCLES-1)*TAG_W+:TAG_W];

endmodule
