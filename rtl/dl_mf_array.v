// Complex MAC array of dl_mf
//
// ROWS x COLS complex products a[r][c] * b[c] (or conj(a) * b), summed per
// row by a pipelined adder tree. The same array serves the matched filter
// (conj(Hs) y), the A product and the G_T x_T product, so the row operand is
// as wide as G and the column operand as wide as y.
`include "dl_defs.vh"

module dl_mf_array #(
    parameter ROWS  = 16,
    parameter COLS  = 16,
    parameter A_W   = 24,
    parameter B_W   = 16,
    parameter SUM_W = 48,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire in_conj,
    input wire [TAG_W-1:0] in_tag,
    input wire [ROWS*COLS*A_W-1:0] in_a_re,
    input wire [ROWS*COLS*A_W-1:0] in_a_im,
    input wire [COLS*B_W-1:0] in_b_re,
    input wire [COLS*B_W-1:0] in_b_im,

    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [ROWS*SUM_W-1:0] out_re,
    output wire [ROWS*SUM_W-1:0] out_im
);

  localparam PROD_W = A_W + B_W;

  // Products
  reg [ROWS*COLS*PROD_W-1:0] rr_reg;
  reg [ROWS*COLS*PROD_W-1:0] ii_reg;
  reg [ROWS*COLS*PROD_W-1:0] ri_reg;
  reg [ROWS*COLS*PROD_W-1:0] ir_reg;
  reg prod_valid_reg;
  reg prod_conj_reg;
  reg [TAG_W-1:0] prod_tag_reg;

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        localparam E = r * COLS + c;
        wire signed [A_W-1:0] a_re = in_a_re[E*A_W+:A_W];
        wire signed [A_W-1:0] a_im = in_a_im[E*A_W+:A_W];
        wire signed [B_W-1:0] b_re = in_b_re[c*B_W+:B_W];
        wire signed [B_W-1:0] b_im = in_b_im[c*B_W+:B_W];

        always @(posedge clk) begin
          rr_reg[E*PROD_W+:PROD_W] <= a_re * b_re;
          ii_reg[E*PROD_W+:PROD_W] <= a_im * b_im;
          ri_reg[E*PROD_W+:PROD_W] <= a_re * b_im;
          ir_reg[E*PROD_W+:PROD_W] <= a_im * b_re;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= in_valid;
    end
    prod_conj_reg <= in_conj;
    prod_tag_reg  <= in_tag;
  end

  // Complex sum of each product, then row sums
  reg [2*ROWS*COLS*SUM_W-1:0] entry_reg;
  reg entry_valid_reg;
  reg [TAG_W-1:0] entry_tag_reg;
  integer p;
  integer q;

  function automatic [SUM_W-1:0] widen;
    input [PROD_W-1:0] value;
    begin
      widen = {{(SUM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= prod_valid_reg;
    end
    entry_tag_reg <= prod_tag_reg;
    for (p = 0; p < ROWS; p = p + 1) begin
      for (q = 0; q < COLS; q = q + 1) begin
        if (prod_conj_reg) begin
          entry_reg[(p*COLS+q)*SUM_W+:SUM_W] <= widen(
              rr_reg[(p*COLS+q)*PROD_W+:PROD_W]
          ) + widen(
              ii_reg[(p*COLS+q)*PROD_W+:PROD_W]
          );
          entry_reg[((ROWS+p)*COLS+q)*SUM_W+:SUM_W] <= widen(
              ri_reg[(p*COLS+q)*PROD_W+:PROD_W]
          ) - widen(
              ir_reg[(p*COLS+q)*PROD_W+:PROD_W]
          );
        end else begin
          entry_reg[(p*COLS+q)*SUM_W+:SUM_W] <= widen(
              rr_reg[(p*COLS+q)*PROD_W+:PROD_W]
          ) - widen(
              ii_reg[(p*COLS+q)*PROD_W+:PROD_W]
          );
          entry_reg[((ROWS+p)*COLS+q)*SUM_W+:SUM_W] <= widen(
              ri_reg[(p*COLS+q)*PROD_W+:PROD_W]
          ) + widen(
              ir_reg[(p*COLS+q)*PROD_W+:PROD_W]
          );
        end
      end
    end
  end

  wire [2*ROWS*SUM_W-1:0] row_sum;

  dl_chan_tree #(
      .LANES(2 * ROWS),
      .TERMS(COLS),
      .W(SUM_W),
      .TAG_W(TAG_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(entry_valid_reg),
      .in_tag(entry_tag_reg),
      .in_terms(entry_reg),
      .out_valid(out_valid),
      .out_tag(out_tag),
      .out_sum(row_sum)
  );

  assign out_re = row_sum[ROWS*SUM_W-1:0];
  assign out_im = row_sum[2*ROWS*SUM_W-1:ROWS*SUM_W];

endmodule
