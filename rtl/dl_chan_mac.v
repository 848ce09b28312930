// Complex multiply-accumulate array of dl_chan
//
// LANES complex products a_k*b_k (or conj(a_k)*b_k) are summed by a pipelined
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

  localparam PROD_W = A_W + B_W;
  localparam LEVELS = $clog2(LANES);

  // Products
  reg [LANES*PROD_W-1:0] prod_rr_reg;
  reg [LANES*PROD_W-1:0] prod_ii_reg;
  reg [LANES*PROD_W-1:0] prod_ri_reg;
  reg [LANES*PROD_W-1:0] prod_ir_reg;
  reg prod_valid_reg;
  reg prod_conj_reg;
  reg [TAG_W-1:0] prod_tag_reg;

  genvar k;
  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane
      wire signed [A_W-1:0] a_re = in_a_re[k*A_W+:A_W];
      wire signed [A_W-1:0] a_im = in_a_im[k*A_W+:A_W];
      wire signed [B_W-1:0] b_re = in_b_re[k*B_W+:B_W];
      wire signed [B_W-1:0] b_im = in_b_im[k*B_W+:B_W];

      always @(posedge clk) begin
        prod_rr_reg[k*PROD_W+:PROD_W] <= a_re * b_re;
        prod_ii_reg[k*PROD_W+:PROD_W] <= a_im * b_im;
        prod_ri_reg[k*PROD_W+:PROD_W] <= a_re * b_im;
        prod_ir_reg[k*PROD_W+:PROD_W] <= a_im * b_re;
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

  // Lane sums
  reg [LANES*SUM_W-1:0] lane_re_reg;
  reg [LANES*SUM_W-1:0] lane_im_reg;
  reg lane_valid_reg;
  reg [TAG_W-1:0] lane_tag_reg;

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_lane_sum
      wire signed [SUM_W-1:0] rr = {
        {(SUM_W - PROD_W) {prod_rr_reg[k*PROD_W+PROD_W-1]}}, prod_rr_reg[k*PROD_W+:PROD_W]
      };
      wire signed [SUM_W-1:0] ii = {
        {(SUM_W - PROD_W) {prod_ii_reg[k*PROD_W+PROD_W-1]}}, prod_ii_reg[k*PROD_W+:PROD_W]
      };
      wire signed [SUM_W-1:0] ri = {
        {(SUM_W - PROD_W) {prod_ri_reg[k*PROD_W+PROD_W-1]}}, prod_ri_reg[k*PROD_W+:PROD_W]
      };
      wire signed [SUM_W-1:0] ir = {
        {(SUM_W - PROD_W) {prod_ir_reg[k*PROD_W+PROD_W-1]}}, prod_ir_reg[k*PROD_W+:PROD_W]
      };

      always @(posedge clk) begin
        if (prod_conj_reg) begin
          lane_re_reg[k*SUM_W+:SUM_W] <= rr + ii;
          lane_im_reg[k*SUM_W+:SUM_W] <= ri - ir;
        end else begin
          lane_re_reg[k*SUM_W+:SUM_W] <= rr - ii;
          lane_im_reg[k*SUM_W+:SUM_W] <= ri + ir;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_valid_reg <= 1'b0;
    end else begin
      lane_valid_reg <= prod_valid_reg;
    end
    lane_tag_reg <= prod_tag_reg;
  end

  // Adder tree, registered after every second level but the last
  wire [LANES*SUM_W-1:0] level_re[0:LEVELS];
  wire [LANES*SUM_W-1:0] level_im[0:LEVELS];
  wire level_valid[0:LEVELS];
  wire [TAG_W-1:0] level_tag[0:LEVELS];

  assign level_re[0] = lane_re_reg;
  assign level_im[0] = lane_im_reg;
  assign level_valid[0] = lane_valid_reg;
  assign level_tag[0] = lane_tag_reg;

  genvar v;
  generate
    for (v = 0; v < LEVELS; v = v + 1) begin : g_level
      localparam NODES = LANES >> (v + 1);
      wire [LANES*SUM_W-1:0] sum_re;
      wire [LANES*SUM_W-1:0] sum_im;

      for (k = 0; k < NODES; k = k + 1) begin : g_node
        assign sum_re[k*SUM_W+:SUM_W] = level_re[v][2*k*SUM_W+:SUM_W] + level_re[v][(2*k+1)*SUM_W+:SUM_W];
        assign sum_im[k*SUM_W+:SUM_W] = level_im[v][2*k*SUM_W+:SUM_W] + level_im[v][(2*k+1)*SUM_W+:SUM_W];
      end
      if (NODES < LANES) begin : g_pad
        assign sum_re[LANES*SUM_W-1:NODES*SUM_W] = {((LANES - NODES) * SUM_W) {1'b0}};
        assign sum_im[LANES*SUM_W-1:NODES*SUM_W] = {((LANES - NODES) * SUM_W) {1'b0}};
      end

      if ((v % 2 == 1) && (v != LEVELS - 1)) begin : g_reg
        reg [LANES*SUM_W-1:0] re_reg;
        reg [LANES*SUM_W-1:0] im_reg;
        reg valid_reg;
        reg [TAG_W-1:0] tag_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            valid_reg <= 1'b0;
          end else begin
            valid_reg <= level_valid[v];
          end
          re_reg  <= sum_re;
          im_reg  <= sum_im;
          tag_reg <= level_tag[v];
        end

        assign level_re[v+1] = re_reg;
        assign level_im[v+1] = im_reg;
        assign level_valid[v+1] = valid_reg;
        assign level_tag[v+1] = tag_reg;
      end else begin : g_wire
        assign level_re[v+1] = sum_re;
        assign level_im[v+1] = sum_im;
        assign level_valid[v+1] = level_valid[v];
        assign level_tag[v+1] = level_tag[v];
      end
    end
  endgenerate

  // Outputs
  reg out_valid_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg [SUM_W-1:0] out_re_reg;
  reg [SUM_W-1:0] out_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= level_valid[LEVELS];
    end
    out_tag_reg <= level_tag[LEVELS];
    out_re_reg  <= level_re[LEVELS][SUM_W-1:0];
    out_im_reg  <= level_im[LEVELS][SUM_W-1:0];
  end

  assign out_valid = out_valid_reg;
  assign out_tag = out_tag_reg;
  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
