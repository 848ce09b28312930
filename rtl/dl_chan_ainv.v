// A = W^H D^-1 W of dl_chan, two entries of the upper triangle per cycle
//
// We select the two columns of W for each entry, keep only the kept pivots
// k >= max(l, m) and pass them to a term unit. Each unit returns conj(A_lm).
`include "dl_defs.vh"

module dl_chan_ainv #(
    parameter N_LAYERS = 16,
    parameter L_W = 26,
    parameter A_W = 48
) (
    input wire clk,
    input wire rst_n,

    input wire issue,
    input wire second_valid,
    input wire [$clog2(N_LAYERS)-1:0] first_row_in,
    input wire [$clog2(N_LAYERS)-1:0] first_col_in,
    input wire [$clog2(N_LAYERS)-1:0] second_row_in,
    input wire [$clog2(N_LAYERS)-1:0] second_col_in,
    input wire [$clog2(N_LAYERS):0] count,
    input wire [N_LAYERS-1:0] dropped,
    input wire [6:0] frac,
    input wire [N_LAYERS*`DL_RCP_W-1:0] pivot_m,
    input wire [N_LAYERS*`DL_RCP_E_W-1:0] pivot_e,
    input wire [N_LAYERS*N_LAYERS*L_W-1:0] w_re,
    input wire [N_LAYERS*N_LAYERS*L_W-1:0] w_im,

    output wire first_valid,
    output wire [$clog2(N_LAYERS)-1:0] first_row,
    output wire [$clog2(N_LAYERS)-1:0] first_col,
    output wire [A_W-1:0] first_re,
    output wire [A_W-1:0] first_im,
    output wire pair_valid,
    output wire [$clog2(N_LAYERS)-1:0] pair_row,
    output wire [$clog2(N_LAYERS)-1:0] pair_col,
    output wire [A_W-1:0] pair_re,
    output wire [A_W-1:0] pair_im
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam [L_W-1:0] W_ONE = 26'd262144;

  integer t;

  reg [N*L_W-1:0] first_a_re;
  reg [N*L_W-1:0] first_a_im;
  reg [N*L_W-1:0] first_b_re;
  reg [N*L_W-1:0] first_b_im;
  reg [N*L_W-1:0] pair_a_re;
  reg [N*L_W-1:0] pair_a_im;
  reg [N*L_W-1:0] pair_b_re;
  reg [N*L_W-1:0] pair_b_im;
  reg [N*M_W-1:0] term_scale;
  reg [N*L_W-1:0] w_row_re;
  reg [N*L_W-1:0] w_row_im;
  reg [N*7-1:0] term_shift;
  wire [31:0] first_row_position = {{(32 - IDX_W) {1'b0}}, first_row_in};
  wire [31:0] first_col_position = {{(32 - IDX_W) {1'b0}}, first_col_in};
  wire [31:0] second_row_position = {{(32 - IDX_W) {1'b0}}, second_row_in};
  wire [31:0] second_col_position = {{(32 - IDX_W) {1'b0}}, second_col_in};

  always @(*) begin
    for (t = 0; t < N; t = t + 1) begin
      term_scale[t*M_W+:M_W] = pivot_m[t*M_W+:M_W];
      term_shift[t*7+:7] = 7'd36 + {1'b0, pivot_e[t*E_W+:E_W]} - frac;
      // Row t of W first, so every entry select is a plain index times L_W
      w_row_re = w_re[t*N*L_W+:N*L_W];
      w_row_im = w_im[t*N*L_W+:N*L_W];
      if ((t >= first_col_position) && (t < count) && !dropped[t]) begin
        first_a_re[t*L_W+:L_W] = (t == first_row_position) ? W_ONE : w_row_re[first_row_in*L_W+:L_W];
        first_a_im[t*L_W+:L_W] = (t == first_row_position) ? {L_W{1'b0}} : w_row_im[first_row_in*L_W+:L_W];
        first_b_re[t*L_W+:L_W] = (t == first_col_position) ? W_ONE : w_row_re[first_col_in*L_W+:L_W];
        first_b_im[t*L_W+:L_W] = (t == first_col_position) ? {L_W{1'b0}} : w_row_im[first_col_in*L_W+:L_W];
      end else begin
        first_a_re[t*L_W+:L_W] = {L_W{1'b0}};
        first_a_im[t*L_W+:L_W] = {L_W{1'b0}};
        first_b_re[t*L_W+:L_W] = {L_W{1'b0}};
        first_b_im[t*L_W+:L_W] = {L_W{1'b0}};
      end
      if ((t >= second_col_position) && (t < count) && !dropped[t]) begin
        pair_a_re[t*L_W+:L_W] = (t == second_row_position) ? W_ONE : w_row_re[second_row_in*L_W+:L_W];
        pair_a_im[t*L_W+:L_W] = (t == second_row_position) ? {L_W{1'b0}} :
            w_row_im[second_row_in*L_W+:L_W];
        pair_b_re[t*L_W+:L_W] = (t == second_col_position) ? W_ONE : w_row_re[second_col_in*L_W+:L_W];
        pair_b_im[t*L_W+:L_W] = (t == second_col_position) ? {L_W{1'b0}} :
            w_row_im[second_col_in*L_W+:L_W];
      end else begin
        pair_a_re[t*L_W+:L_W] = {L_W{1'b0}};
        pair_a_im[t*L_W+:L_W] = {L_W{1'b0}};
        pair_b_re[t*L_W+:L_W] = {L_W{1'b0}};
        pair_b_im[t*L_W+:L_W] = {L_W{1'b0}};
      end
    end
  end

  wire [2*IDX_W-1:0] first_tag;
  wire [2*IDX_W-1:0] pair_tag;
  assign first_row = first_tag[2*IDX_W-1:IDX_W];
  assign first_col = first_tag[IDX_W-1:0];
  assign pair_row  = pair_tag[2*IDX_W-1:IDX_W];
  assign pair_col  = pair_tag[IDX_W-1:0];

  dl_chan_aterm #(
      .N_LAYERS(N_LAYERS),
      .L_W(L_W),
      .A_W(A_W),
      .TAG_W(2 * IDX_W)
  ) u_first (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue),
      .in_tag({first_row_in, first_col_in}),
      .in_a_re(first_a_re),
      .in_a_im(first_a_im),
      .in_b_re(first_b_re),
      .in_b_im(first_b_im),
      .in_scale(term_scale),
      .in_shift(term_shift),
      .out_valid(first_valid),
      .out_tag(first_tag),
      .out_re(first_re),
      .out_im(first_im)
  );

  dl_chan_aterm #(
      .N_LAYERS(N_LAYERS),
      .L_W(L_W),
      .A_W(A_W),
      .TAG_W(2 * IDX_W)
  ) u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue && second_valid),
      .in_tag({second_row_in, second_col_in}),
      .in_a_re(pair_a_re),
      .in_a_im(pair_a_im),
      .in_b_re(pair_b_re),
      .in_b_im(pair_b_im),
      .in_scale(term_scale),
      .in_shift(term_shift),
      .out_valid(pair_valid),
      .out_tag(pair_tag),
      .out_re(pair_re),
      .out_im(pair_im)
  );

endmodule
