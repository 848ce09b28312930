// Pipelined adder tree, data only
//
// LANES sums of TERMS signed values each (the count is padded to a power of
// two), registered after every second level and after the last, so a sum
// leaves (clog2(TERMS) + 1) / 2 cycles after its terms. Users carry their
// valid and tag alongside.
module dl_sum_tree #(
    parameter LANES = 2,
    parameter TERMS = 16,
    parameter W = 48
) (
    input wire clk,

    input  wire [LANES*TERMS*W-1:0] in_terms,
    output wire [      LANES*W-1:0] out_sum
);

  localparam LEVELS = (TERMS > 1) ? $clog2(TERMS) : 1;
  localparam WIDTH = 1 << LEVELS;

  genvar v;
  genvar k;
  genvar n;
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

endmodule
