// One row of the dl_mf MAC array
//
// The row picks its operand words (conj(Hs) for an IQ beat, A16 for the A
// product, G for G_T x_T), multiplies them with the column operands on COLS
// complex MACs, each of which registers its own operands, and sums them in a
// pipelined tree. The select arrives with the RAM read, one cycle ahead of
// the words it picks, so that every row registers its own copy and no single
// flop drives the whole array.
`include "dl_defs.vh"

module dl_mf_row #(
    parameter N_LAYERS = 16,
    parameter COLS = 16,
    parameter A_W = `DL_GZ_W,
    parameter B_W = `DL_MF_IQ_W,
    parameter SUM_W = `DL_MF_SUM_W
) (
    input wire clk,

    input wire [`DL_MF_OPS-1:0] sel_ahead,
    input wire [COLS*2*`DL_HS_W-1:0] in_h,
    input wire [N_LAYERS*2*`DL_A_W-1:0] in_a,
    input wire [N_LAYERS*2*`DL_GZ_W-1:0] in_g,
    input wire [COLS*B_W-1:0] in_b_re,
    input wire [COLS*B_W-1:0] in_b_im,

    output wire [SUM_W-1:0] out_re,
    output wire [SUM_W-1:0] out_im
);

  localparam N = N_LAYERS;
  localparam GZ_W = `DL_GZ_W;
  localparam HS_W = `DL_HS_W;
  localparam A16_W = `DL_A_W;
  localparam SEL_BEAT = 0;
  localparam SEL_X = 1;
  localparam SEL_T = 2;

  // Select copy
  reg [`DL_MF_OPS-1:0] sel_reg;

  always @(posedge clk) begin
    sel_reg <= sel_ahead;
  end

  // Operands, registered in the MACs
  wire [COLS*A_W-1:0] a_re_pick;
  wire [COLS*A_W-1:0] a_im_pick;

  genvar c;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_operand
      wire [A_W-1:0] h_re = {{(A_W - HS_W) {in_h[c*2*HS_W+HS_W-1]}}, in_h[c*2*HS_W+:HS_W]};
      wire [A_W-1:0] h_im = {
        {(A_W - HS_W) {in_h[c*2*HS_W+HS_W+HS_W-1]}}, in_h[c*2*HS_W+HS_W+:HS_W]
      };
      wire [A_W-1:0] a_re;
      wire [A_W-1:0] a_im;
      wire [A_W-1:0] g_re;
      wire [A_W-1:0] g_im;

      // A and G have N columns, the rest of the row multiplies by zero
      if (c < N) begin : g_layer
        assign a_re = {{(A_W - A16_W) {in_a[c*2*A16_W+A16_W-1]}}, in_a[c*2*A16_W+:A16_W]};
        assign a_im = {
          {(A_W - A16_W) {in_a[c*2*A16_W+A16_W+A16_W-1]}}, in_a[c*2*A16_W+A16_W+:A16_W]
        };
        assign g_re = in_g[c*2*GZ_W+:GZ_W];
        assign g_im = in_g[c*2*GZ_W+GZ_W+:GZ_W];
      end else begin : g_unused
        assign a_re = {A_W{1'b0}};
        assign a_im = {A_W{1'b0}};
        assign g_re = {A_W{1'b0}};
        assign g_im = {A_W{1'b0}};
      end

      assign a_re_pick[c*A_W+:A_W] = ({A_W{sel_reg[SEL_BEAT]}} & h_re) |
          ({A_W{sel_reg[SEL_X]}} & a_re) | ({A_W{sel_reg[SEL_T]}} & g_re);
      assign a_im_pick[c*A_W+:A_W] = ({A_W{sel_reg[SEL_BEAT]}} & h_im) |
          ({A_W{sel_reg[SEL_X]}} & a_im) | ({A_W{sel_reg[SEL_T]}} & g_im);
    end
  endgenerate

  // Complex products, three cycles from the operands
  wire [2*COLS*SUM_W-1:0] entry;

  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_col
      dl_mf_mac #(
          .A_W  (A_W),
          .B_W  (B_W),
          .SUM_W(SUM_W)
      ) u_mac (
          .clk(clk),
          .conj(sel_reg[SEL_BEAT]),
          .a_re(a_re_pick[c*A_W+:A_W]),
          .a_im(a_im_pick[c*A_W+:A_W]),
          .b_re(in_b_re[c*B_W+:B_W]),
          .b_im(in_b_im[c*B_W+:B_W]),
          .out_re(entry[c*SUM_W+:SUM_W]),
          .out_im(entry[(COLS+c)*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // Row sums
  wire [2*SUM_W-1:0] row_sum;

  dl_sum_tree #(
      .LANES(2),
      .TERMS(COLS),
      .W(SUM_W)
  ) u_tree (
      .clk(clk),
      .in_terms(entry),
      .out_sum(row_sum)
  );

  assign out_re = row_sum[SUM_W-1:0];
  assign out_im = row_sum[2*SUM_W-1:SUM_W];

endmodule
