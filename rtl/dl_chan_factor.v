// Factor stage of dl_chan and the complex MAC array
//
// dl_chan_ldl factors each block, inverts its triangle and forms A of the
// block before, and dl_chan_array takes every complex product of the unit.
// The array also serves the Gram passes of the front stage, whose operands
// come in and whose results go out through this module.
`include "dl_defs.vh"

module dl_chan_factor #(
    parameter N_LAYERS = 16,
    parameter CHAN_MACS = 32,
    parameter TAG_W = 57
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire m_valid,
    input wire [$clog2(N_LAYERS)-1:0] m_row,
    input wire [N_LAYERS*2*`DL_GZ_W-1:0] m_data,
    input wire [N_LAYERS*`DL_CHAN_LAMBDA_W-1:0] lambda,

    output wire rcp_req_valid,
    output wire [`DL_CHAN_RCP_IN_W-1:0] rcp_req_x,
    output wire [$clog2(N_LAYERS)-1:0] rcp_req_index,
    input wire rcp_valid,
    input wire [$clog2(N_LAYERS)-1:0] rcp_index,
    input wire [`DL_RCP_W-1:0] rcp_m,
    input wire [`DL_RCP_E_W-1:0] rcp_e,

    output wire factored,
    output wire [N_LAYERS-1:0] dropped,
    output wire [`DL_CHAN_FRAC_W-1:0] a_frac,

    input wire a_start,
    input wire a_hold,
    output wire a_valid,
    output wire [$clog2(N_LAYERS)-1:0] a_row,
    output wire [N_LAYERS*2*`DL_CHAN_A_W-1:0] a_data,

    // Gram passes of the front stage
    input wire gram_req,
    input wire gram_two,
    output wire gram_grant,
    output wire gram_grant_two,
    input wire [2*N_LAYERS*`DL_HS_W-1:0] gram_a_re,
    input wire [2*N_LAYERS*`DL_HS_W-1:0] gram_a_im,
    input wire [2*N_LAYERS*`DL_HS_W-1:0] gram_b_re,
    input wire [2*N_LAYERS*`DL_HS_W-1:0] gram_b_im,
    input wire [2*TAG_W-1:0] gram_tag,
    output wire [`DL_CHAN_SLOTS-1:0] gram_back,
    output wire [`DL_CHAN_SLOTS*TAG_W-1:0] array_tag,
    output wire [`DL_CHAN_SLOTS*(`DL_CHAN_LANE_W+$clog2(N_LAYERS))-1:0] array_re,
    output wire [`DL_CHAN_SLOTS*(`DL_CHAN_LANE_W+$clog2(N_LAYERS))-1:0] array_im
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam HS_W = `DL_HS_W;
  localparam U_W = `DL_CHAN_U_W;
  localparam L_W = `DL_CHAN_L_W;
  localparam TERM_SHIFT_W = `DL_CHAN_SHIFT_W;
  localparam SOURCE_W = `DL_CHAN_SOURCE_W;
  localparam SLOTS_W = `DL_CHAN_SLOTS;
  localparam SPAN_W = `DL_CHAN_SPAN_W;
  localparam ARRAY_SUM_W = `DL_CHAN_LANE_W + IDX_W;

  genvar gi;

  wire [SLOTS_W-1:0] array_valid;
  wire [SLOTS_W*SOURCE_W-1:0] array_source;
  wire [SLOTS_W-1:0] a_back;
  wire [SLOTS_W-1:0] ldl_back;
  // Factorization
  wire ldl_req;
  wire [SPAN_W-1:0] ldl_span;
  wire ldl_conj;
  wire [N*L_W-1:0] ldl_a_re;
  wire [N*L_W-1:0] ldl_a_im;
  wire [N*U_W-1:0] ldl_b_re;
  wire [N*U_W-1:0] ldl_b_im;
  wire [TAG_W-1:0] ldl_tag;
  // The hold of dl_chan_post is applied here, outside dl_chan_ldl, so no
  // path runs through the block from an input to an output.
  wire a_busy;
  wire a_req = a_busy && !a_hold;
  wire a_two;
  wire a_grant;
  wire a_grant_two;
  wire [2*SPAN_W-1:0] a_span;
  wire [2*N*L_W-1:0] a_a_re;
  wire [2*N*L_W-1:0] a_a_im;
  wire [2*N*U_W-1:0] a_b_re;
  wire [2*N*U_W-1:0] a_b_im;
  wire [2*TAG_W-1:0] a_tag;
  wire [N*TERM_SHIFT_W-1:0] a_shift;

  dl_chan_ldl #(
      .N_LAYERS(N_LAYERS),
      .TAG_W(TAG_W),
      .SUM_W(ARRAY_SUM_W)
  ) u_ldl (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .layers(layers),
      .m_valid(m_valid),
      .m_row(m_row),
      .m_data(m_data),
      .lambda(lambda),
      .rcp_req_valid(rcp_req_valid),
      .rcp_req_x(rcp_req_x),
      .rcp_req_index(rcp_req_index),
      .rcp_valid(rcp_valid),
      .rcp_index(rcp_index),
      .rcp_m(rcp_m),
      .rcp_e(rcp_e),
      .factored(factored),
      .dropped(dropped),
      .a_frac(a_frac),
      .op_req(ldl_req),
      .op_span(ldl_span),
      .op_conj(ldl_conj),
      .op_a_re(ldl_a_re),
      .op_a_im(ldl_a_im),
      .op_b_re(ldl_b_re),
      .op_b_im(ldl_b_im),
      .op_tag(ldl_tag),
      .a_start(a_start),
      .a_hold(a_hold),
      .a_busy(a_busy),
      .a_two(a_two),
      .a_grant(a_grant),
      .a_grant_two(a_grant_two),
      .a_span(a_span),
      .a_op_a_re(a_a_re),
      .a_op_a_im(a_a_im),
      .a_op_b_re(a_b_re),
      .a_op_b_im(a_b_im),
      .a_op_tag(a_tag),
      .a_shift(a_shift),
      .a_valid(a_valid),
      .a_row(a_row),
      .a_data(a_data),
      .back_op_valid(ldl_back),
      .back_a_valid(a_back),
      .back_tag(array_tag),
      .back_re(array_re),
      .back_im(array_im)
  );

  // Complex MAC array, shared by the three stages
  dl_chan_array #(
      .N_LAYERS(N_LAYERS),
      .CHAN_MACS(CHAN_MACS),
      .HS_W(HS_W),
      .TAG_W(TAG_W)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .ldl_req(ldl_req),
      .ldl_span(ldl_span),
      .a_req(a_req),
      .a_two(a_two),
      .a_span(a_span),
      .gram_req(gram_req),
      .gram_two(gram_two),
      .a_grant(a_grant),
      .a_grant_two(a_grant_two),
      .gram_grant(gram_grant),
      .gram_grant_two(gram_grant_two),
      .ldl_conj(ldl_conj),
      .ldl_a_re(ldl_a_re),
      .ldl_a_im(ldl_a_im),
      .ldl_b_re(ldl_b_re),
      .ldl_b_im(ldl_b_im),
      .ldl_tag(ldl_tag),
      .a_a_re(a_a_re),
      .a_a_im(a_a_im),
      .a_b_re(a_b_re),
      .a_b_im(a_b_im),
      .a_tag(a_tag),
      .a_shift(a_shift),
      .gram_a_re(gram_a_re),
      .gram_a_im(gram_a_im),
      .gram_b_re(gram_b_re),
      .gram_b_im(gram_b_im),
      .gram_tag(gram_tag),
      .res_valid(array_valid),
      .res_source(array_source),
      .res_tag(array_tag),
      .res_re(array_re),
      .res_im(array_im)
  );

  // The array's results leave unregistered, and dl_chan_ldl and
  // dl_chan_front each register them at their edge
  generate
    for (gi = 0; gi < SLOTS_W; gi = gi + 1) begin : g_back
      wire [SOURCE_W-1:0] source = array_source[gi*SOURCE_W+:SOURCE_W];

      assign ldl_back[gi] = array_valid[gi] && (source == `DL_CHAN_SRC_LDL);
      assign a_back[gi] = array_valid[gi] && (source == `DL_CHAN_SRC_A);
      assign gram_back[gi] = array_valid[gi] && (source == `DL_CHAN_SRC_GRAM);
    end
  endgenerate

endmodule
