// Pipelined adder trees, registered after every second level
//
// LANES independent sums of TERMS signed values each on dl_sum_tree, with
// one valid bit and tag travelling alongside. Used wherever dl_chan reduces
// more than four terms in one operation.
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

  // Valid and tag
  wire level_valid[0:LEVELS];
  wire [TAG_W-1:0] level_tag[0:LEVELS];

  assign level_valid[0] = in_valid;
  assign level_tag[0]   = in_tag;

  genvar v;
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
  dl_sum_tree #(
      .LANES(LANES),
      .TERMS(TERMS),
      .W(W)
  ) u_sum (
      .clk(clk),
      .in_terms(in_terms),
      .out_sum(out_sum)
  );

  assign out_valid = level_valid[LEVELS];
  assign out_tag   = level_tag[LEVELS];

endmodule
