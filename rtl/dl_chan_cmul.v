// One complex product lane of dl_chan_ldl, on the shared dl_mf_mac product
`include "dl_defs.vh"

module dl_chan_cmul #(
    parameter A_W   = 16,
    parameter B_W   = 16,
    parameter OUT_W = 40
) (
    input wire clk,

    input wire in_conj,
    input wire [A_W-1:0] in_a_re,
    input wire [A_W-1:0] in_a_im,
    input wire [B_W-1:0] in_b_re,
    input wire [B_W-1:0] in_b_im,

    output wire [OUT_W-1:0] out_re,
    output wire [OUT_W-1:0] out_im
);

  dl_mf_mac #(
      .A_W  (A_W),
      .B_W  (B_W),
      .SUM_W(OUT_W)
  ) u_product (
      .clk(clk),
      .conj(in_conj),
      .a_re(in_a_re),
      .a_im(in_a_im),
      .b_re(in_b_re),
      .b_im(in_b_im),
      .out_re(out_re),
      .out_im(out_im)
  );

endmodule
