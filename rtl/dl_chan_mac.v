// Complex multiply-accumulate array of dl_chan
//
// LANES complex products a_k*b_k (or conj(a_k)*b_k) come from one dl_mf_mac
// each, the product that the dl_mf array uses, and are summed by a pipelined
// adder tree. A tag rides along with each operation and comes out with its sum.
`include "dl_defs.vh"

module dl_chan_mac #(
    parameter LANES = 32,
    parameter A_W   = 18,
    parameter B_W   = 18,
    parameter SUM_W = 42,
    parameter TAG_W = 16
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire in_conj,
    input wire [LANES*A_W-1:0] in_a_re,
    input wire [LANES*A_W-1:0] in_a_im,
    input wire [LANES*B_W-1:0] in_b_re,
    input wire [LANES*B_W-1:0] in_b_im,
    input wire [TAG_W-1:0] in_tag,

    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [SUM_W-1:0] out_re,
    output wire [SUM_W-1:0] out_im
);

  localparam LANE_STAGES = 2;

  // Lanes
  wire [LANES*SUM_W-1:0] lane_re;
  wire [LANES*SUM_W-1:0] lane_im;

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      dl_mf_mac #(
          .A_W  (A_W),
          .B_W  (B_W),
          .SUM_W(SUM_W)
      ) u_lane (
          .clk(clk),
          .conj(in_conj),
          .a_re(in_a_re[k*A_W+:A_W]),
          .a_im(in_a_im[k*A_W+:A_W]),
          .b_re(in_b_re[k*B_W+:B_W]),
          .b_im(in_b_im[k*B_W+:B_W]),
          .out_re(lane_re[k*SUM_W+:SUM_W]),
          .out_im(lane_im[k*SUM_W+:SUM_W])
      );
    end
  endgenerate

  // Valid and tag beside the lanes
  reg [LANE_STAGES-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LANE_STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LANE_STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LANE_STAGES-2:0], in_valid};
    end
    tag_reg[0] <= in_tag;
    tag_reg[1] <= tag_reg[0];
  end

  // Adder tree
  wire [2*SUM_W-1:0] sum;

  dl_chan_tree #(
      .LANES(2),
      .TERMS(LANES),
      .W(SUM_W),
      .TAG_W(TAG_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_reg[LANE_STAGES-1]),
      .in_tag(tag_reg[LANE_STAGES-1]),
      .in_terms({lane_im, lane_re}),
      .out_valid(out_valid),
      .out_tag(out_tag),
      .out_sum(sum)
  );

  assign out_re = sum[SUM_W-1:0];
  assign out_im = sum[2*SUM_W-1:SUM_W];

endmodule
