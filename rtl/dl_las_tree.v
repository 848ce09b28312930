// Comparator tree of a search engine: minimum cost change over the lanes
//
// One tree level per register stage. A node takes its right child only when
// that child is a candidate with a strictly smaller cost, so ties go to the
// lower coordinate.
`include "dl_defs.vh"

module dl_las_tree #(
    parameter N_LANES = 32,
    parameter F_W = `DL_F_W,
    parameter LAMBDA_W = `DL_LAMBDA_STEP_W,
    parameter INDEX_W = $clog2(N_LANES)
) (
    input wire clk,

    input wire [N_LANES-1:0] leaf_candidate,
    input wire [N_LANES*F_W-1:0] leaf_cost,
    input wire [N_LANES*LAMBDA_W-1:0] leaf_lambda,

    output wire root_candidate,
    output wire [F_W-1:0] root_cost,
    output wire [LAMBDA_W-1:0] root_lambda,
    output wire [INDEX_W-1:0] root_index
);

  // Nodes in heap order: node 1 is the root, node n has children 2n and 2n+1,
  // and lane k is leaf N_LANES+k.
  wire [N_LANES-1:1] node_candidate;
  wire [N_LANES*F_W-1:F_W] node_cost;
  wire [N_LANES*LAMBDA_W-1:LAMBDA_W] node_lambda;
  wire [N_LANES*INDEX_W-1:INDEX_W] node_index;

  genvar node;
  generate
    for (node = 1; node < N_LANES; node = node + 1) begin : g_node
      wire left_candidate;
      wire right_candidate;
      wire signed [F_W-1:0] left_cost;
      wire signed [F_W-1:0] right_cost;
      wire [LAMBDA_W-1:0] left_lambda;
      wire [LAMBDA_W-1:0] right_lambda;
      wire [INDEX_W-1:0] left_index;
      wire [INDEX_W-1:0] right_index;

      if (2 * node >= N_LANES) begin : g_leaves
        assign left_candidate = leaf_candidate[2*node-N_LANES];
        assign right_candidate = leaf_candidate[2*node+1-N_LANES];
        assign left_cost = leaf_cost[(2*node-N_LANES)*F_W+:F_W];
        assign right_cost = leaf_cost[(2*node+1-N_LANES)*F_W+:F_W];
        assign left_lambda = leaf_lambda[(2*node-N_LANES)*LAMBDA_W+:LAMBDA_W];
        assign right_lambda = leaf_lambda[(2*node+1-N_LANES)*LAMBDA_W+:LAMBDA_W];
        localparam integer LEFT_LANE = 2 * node - N_LANES;
        localparam integer RIGHT_LANE = 2 * node + 1 - N_LANES;
        assign left_index  = LEFT_LANE[INDEX_W-1:0];
        assign right_index = RIGHT_LANE[INDEX_W-1:0];
      end else begin : g_inner
        assign left_candidate = node_candidate[2*node];
        assign right_candidate = node_candidate[2*node+1];
        assign left_cost = node_cost[2*node*F_W+:F_W];
        assign right_cost = node_cost[(2*node+1)*F_W+:F_W];
        assign left_lambda = node_lambda[2*node*LAMBDA_W+:LAMBDA_W];
        assign right_lambda = node_lambda[(2*node+1)*LAMBDA_W+:LAMBDA_W];
        assign left_index = node_index[2*node*INDEX_W+:INDEX_W];
        assign right_index = node_index[(2*node+1)*INDEX_W+:INDEX_W];
      end

      wire take_right = right_candidate && (!left_candidate || (right_cost < left_cost));

      reg candidate_reg;
      reg [F_W-1:0] cost_reg;
      reg [LAMBDA_W-1:0] lambda_reg;
      reg [INDEX_W-1:0] index_reg;

      always @(posedge clk) begin
        candidate_reg <= left_candidate || right_candidate;
        cost_reg <= take_right ? right_cost : left_cost;
        lambda_reg <= take_right ? right_lambda : left_lambda;
        index_reg <= take_right ? right_index : left_index;
      end

      assign node_candidate[node] = candidate_reg;
      assign node_cost[node*F_W+:F_W] = cost_reg;
      assign node_lambda[node*LAMBDA_W+:LAMBDA_W] = lambda_reg;
      assign node_index[node*INDEX_W+:INDEX_W] = index_reg;
    end
  endgenerate

  assign root_candidate = node_candidate[1];
  assign root_cost = node_cost[F_W+:F_W];
  assign root_lambda = node_lambda[LAMBDA_W+:LAMBDA_W];
  assign root_index = node_index[INDEX_W+:INDEX_W];

endmodule
