// Complex MAC array of dl_mf
//
// ROWS x COLS complex products a[r][c] * b[c] (or conj(a) * b), summed per
// row by a pipelined adder tree. The same array serves the matched filter
// (conj(Hs) y), the A product and the G_T x_T product, so the row operand is
// as wide as G and the column operand as wide as y. Operands are registered
// on entry, and with 16 columns a result leaves five cycles after them.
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

  // Operand registers
  // The A operands come straight from the dl_mf RAMs through its operand
  // select, which leaves too little of the cycle for a 24 x 16 multiply, so
  // every operand is registered here first.
  reg [ROWS*COLS*A_W-1:0] a_re_reg;
  reg [ROWS*COLS*A_W-1:0] a_im_reg;
  reg [COLS*B_W-1:0] b_re_reg;
  reg [COLS*B_W-1:0] b_im_reg;
  reg op_valid_reg;
  reg op_conj_reg;
  reg [TAG_W-1:0] op_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= in_valid;
    end
    op_conj_reg <= in_conj;
    op_tag_reg  <= in_tag;
    a_re_reg    <= in_a_re;
    a_im_reg    <= in_a_im;
    b_re_reg    <= in_b_re;
    b_im_reg    <= in_b_im;
  end

  // Complex products, two cycles
  wire [2*ROWS*COLS*SUM_W-1:0] entry;

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        localparam E = r * COLS + c;

        dl_mf_mac #(
            .A_W  (A_W),
            .B_W  (B_W),
            .SUM_W(SUM_W)
        ) u_mac (
            .clk(clk),
            .conj(op_conj_reg),
            .a_re(a_re_reg[E*A_W+:A_W]),
            .a_im(a_im_reg[E*A_W+:A_W]),
            .b_re(b_re_reg[c*B_W+:B_W]),
            .b_im(b_im_reg[c*B_W+:B_W]),
            .out_re(entry[E*SUM_W+:SUM_W]),
            .out_im(entry[(ROWS*COLS+E)*SUM_W+:SUM_W])
        );
      end
    end
  endgenerate

  reg prod_valid_reg;
  reg [TAG_W-1:0] prod_tag_reg;
  reg entry_valid_reg;
  reg [TAG_W-1:0] entry_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg  <= 1'b0;
      entry_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg  <= op_valid_reg;
      entry_valid_reg <= prod_valid_reg;
    end
    prod_tag_reg  <= op_tag_reg;
    entry_tag_reg <= prod_tag_reg;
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
      .in_terms(entry),
      .out_valid(out_valid),
      .out_tag(out_tag),
      .out_sum(row_sum)
  );

  assign out_re = row_sum[ROWS*SUM_W-1:0];
  assign out_im = row_sum[2*ROWS*SUM_W-1:ROWS*SUM_W];

endmodule
