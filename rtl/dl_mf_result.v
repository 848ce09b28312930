// Per-layer results of the dl_mf array, one dl_mf_result_layer per layer
`include "dl_defs.vh"

module dl_mf_result #(
    parameter N_LAYERS = 16,
    parameter SUM_W = 48
) (
    input wire [N_LAYERS*SUM_W-1:0] array_re,
    input wire [N_LAYERS*SUM_W-1:0] array_im,
    input wire accumulate,
    input wire [N_LAYERS*SUM_W-1:0] acc_re,
    input wire [N_LAYERS*SUM_W-1:0] acc_im,
    input wire [N_LAYERS*8-1:0] c_shift,
    input wire [2*N_LAYERS*`DL_C_W-1:0] c_in,
    input wire [N_LAYERS*8-1:0] c_exp_in,
    input wire [N_LAYERS*8-1:0] x_shift,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [N_LAYERS-1:0] tp,
    input wire [2*N_LAYERS-1:0] qm,

    output wire [N_LAYERS*SUM_W-1:0] beat_sum_re,
    output wire [N_LAYERS*SUM_W-1:0] beat_sum_im,
    output wire [2*N_LAYERS*`DL_C_W-1:0] c_next,
    output wire [N_LAYERS*32-1:0] ct_next,
    output wire [2*N_LAYERS*`DL_X_W-1:0] x_next,
    output wire [2*N_LAYERS*`DL_D_W-1:0] d_next,
    output wire [2*N_LAYERS*`DL_Z_W-1:0] gtx_next
);

  localparam N = N_LAYERS;
  localparam C_W = `DL_C_W;
  localparam X_W = `DL_X_W;
  localparam D_W = `DL_D_W;
  localparam Z_W = `DL_Z_W;

  genvar k;
  generate
    for (k = 0; k < N; k = k + 1) begin : g_layer
      wire used = k < layers;

      dl_mf_result_layer #(
          .SUM_W(SUM_W)
      ) u_layer (
          .array_re(array_re[k*SUM_W+:SUM_W]),
          .array_im(array_im[k*SUM_W+:SUM_W]),
          .accumulate(accumulate),
          .acc_re(acc_re[k*SUM_W+:SUM_W]),
          .acc_im(acc_im[k*SUM_W+:SUM_W]),
          .c_shift(c_shift[k*8+:8]),
          .c_in_re(c_in[k*C_W+:C_W]),
          .c_in_im(c_in[(N+k)*C_W+:C_W]),
          .c_exp_in(c_exp_in[k*8+:8]),
          .x_shift(x_shift[k*8+:8]),
          .used(used),
          .searched(used && !tp[k]),
          .qm(qm[2*k+:2]),
          .beat_sum_re(beat_sum_re[k*SUM_W+:SUM_W]),
          .beat_sum_im(beat_sum_im[k*SUM_W+:SUM_W]),
          .c_re(c_next[k*C_W+:C_W]),
          .c_im(c_next[(N+k)*C_W+:C_W]),
          .ct_re(ct_next[k*32+:16]),
          .ct_im(ct_next[k*32+16+:16]),
          .x_re(x_next[k*X_W+:X_W]),
          .x_im(x_next[(N+k)*X_W+:X_W]),
          .d_re(d_next[k*D_W+:D_W]),
          .d_im(d_next[(N+k)*D_W+:D_W]),
          .gtx_re(gtx_next[k*Z_W+:Z_W]),
          .gtx_im(gtx_next[(N+k)*Z_W+:Z_W])
      );
    end
  endgenerate

endmodule
