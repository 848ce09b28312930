// Pipelined adder trees, registered after every second level
//
// LANES independent sums of TERMS signed values each (the count is padded to
// a power of two). One valid bit and tag travel with them. Used wherever
// dl_chan and dl_mf reduce more than four terms in one operation.
`include "dl_defs.vh"

module dl_chan_tree #(
    parameter LANES = 1,
    parameter TERMS = 16,
    parameter W = 48,
    parameter TAG_W = 1
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [LANES*TERMS*W-1:0] in_terms,

    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [LANES*W-1:0] out_sum
);

  localparam LEVELS = (TERMS > 1) ? $clog2(TERMS) : 1;
  localparam WIDTH = 1 << LEVELS;

  // Valid and tag
  wire level_valid[0:LEVELS];
  wire [TAG_W-1:0] level_tag[0:LEVELS];

  assign level_valid[0] = in_valid;
  assign level_tag[0]   = in_tag;

  genvar v;
  genvar k;
  genvar n;
  generate
    for (v = 0; v < LEVELS; v = v + 1) begin : g_control
      if ((v % 2 == 1) || (v == LEVELS - 1)) begin : g_reg
        reg valid_reg;
        reg [TAG_W-1:0] tag_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            valid_reg <= 1'b0;
          end else begin
            valid_reg <= level_valid[v];
          end
          tag_reg <= level_tag[v];
        end

        assign level_valid[v+1] = valid_reg;
        assign level_tag[v+1]   = tag_reg;
      end else begin : g_wire
        assign level_valid[v+1] = level_valid[v];
        assign level_tag[v+1]   = level_tag[v];
      end
    end
  endgenerate

  // Sums
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_lane
      wire [WIDTH*W-1:0] level_sum[0:LEVELS];

      if (WIDTH > TERMS) begin : g_pad
        assign level_sum[0] = {{((WIDTH - TERMS) * W) {1'b0}}, in_terms[n*TERMS*W+:TERMS*W]};
      end else begin : g_full
        assign level_sum[0] = in_terms[n*TERMS*W+:TERMS*W];
      end

      for (v = 0; v < LEVELS; v = v + 1) begin : g_level
        localparam NODES = WIDTH >> (v + 1);
        wire [NODES*W-1:0] sum;

        for (k = 0; k < NODES; k = k + 1) begin : g_node
          assign sum[k*W+:W] = level_sum[v][2*k*W+:W] + level_sum[v][(2*k+1)*W+:W];
        end

        if ((v % 2 == 1) || (v == LEVELS - 1)) begin : g_reg
          reg [NODES*W-1:0] sum_reg;

          always @(posedge clk) begin
            sum_reg <= sum;
          end

          assign level_sum[v+1] = {{((WIDTH - NODES) * W) {1'b0}}, sum_reg};
        end else begin : g_wire
          assign level_sum[v+1] = {{((WIDTH - NODES) * W) {1'b0}}, sum};
        end
      end

      assign out_sum[n*W+:W] = level_sum[LEVELS][W-1:0];
    end
  endgenerate

  assign out_valid = level_valid[LEVELS];
  assign out_tag   = level_tag[LEVELS];

endmodule
