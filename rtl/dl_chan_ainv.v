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
    input wire [`DL_CHAN_FRAC_W-1:0] frac,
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
  localparam SHIFT_W = `DL_CHAN_SHIFT_W;
  localparam [SHIFT_W-1:0] TERM_SHIFT = 2 * `DL_CHAN_L_FRAC;

  integer t;

  reg [N*M_W-1:0] term_scale;
  reg [N*SHIFT_W-1:0] term_shift;
  reg [N-1:0] first_keep;
  reg [N-1:0] first_row_hit;
  reg [N-1:0] first_col_hit;
  reg [N-1:0] second_keep;
  reg [N-1:0] second_row_hit;
  reg [N-1:0] second_col_hit;
  wire [31:0] first_row_position = {{(32 - IDX_W) {1'b0}}, first_row_in};
  wire [31:0] first_col_position = {{(32 - IDX_W) {1'b0}}, first_col_in};
  wire [31:0] second_row_position = {{(32 - IDX_W) {1'b0}}, second_row_in};
  wire [31:0] second_col_position = {{(32 - IDX_W) {1'b0}}, second_col_in};

  always @(*) begin
    for (t = 0; t < N; t = t + 1) begin
      term_scale[t*M_W+:M_W] = pivot_m[t*M_W+:M_W];
      term_shift[t*SHIFT_W+:SHIFT_W] = TERM_SHIFT + {1'b0, pivot_e[t*E_W+:E_W]} - frac;
      first_keep[t] = (t >= first_col_position) && (t < count) && !dropped[t];
      first_row_hit[t] = t == first_row_position;
      first_col_hit[t] = t == first_col_position;
      second_keep[t] = (t >= second_col_position) && (t < count) && !dropped[t];
      second_row_hit[t] = t == second_row_position;
      second_col_hit[t] = t == second_col_position;
    end
  end

  // Row t of W gives entry t of each column operand
  wire [N*L_W-1:0] first_a_re;
  wire [N*L_W-1:0] first_a_im;
  wire [N*L_W-1:0] first_b_re;
  wire [N*L_W-1:0] first_b_im;
  wire [N*L_W-1:0] pair_a_re;
  wire [N*L_W-1:0] pair_a_im;
  wire [N*L_W-1:0] pair_b_re;
  wire [N*L_W-1:0] pair_b_im;

  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_row
      dl_chan_wsel #(
          .N_LAYERS(N_LAYERS),
          .L_W(L_W)
      ) u_select (
          .row_re(w_re[gi*N*L_W+:N*L_W]),
          .row_im(w_im[gi*N*L_W+:N*L_W]),
          .first_row(first_row_in),
          .first_col(first_col_in),
          .second_row(second_row_in),
          .second_col(second_col_in),
          .first_keep(first_keep[gi]),
          .first_row_hit(first_row_hit[gi]),
          .first_col_hit(first_col_hit[gi]),
          .second_keep(second_keep[gi]),
          .second_row_hit(second_row_hit[gi]),
          .second_col_hit(second_col_hit[gi]),
          .first_a_re(first_a_re[gi*L_W+:L_W]),
          .first_a_im(first_a_im[gi*L_W+:L_W]),
          .first_b_re(first_b_re[gi*L_W+:L_W]),
          .first_b_im(first_b_im[gi*L_W+:L_W]),
          .second_a_re(pair_a_re[gi*L_W+:L_W]),
          .second_a_im(pair_a_im[gi*L_W+:L_W]),
          .second_b_re(pair_b_re[gi*L_W+:L_W]),
          .second_b_im(pair_b_im[gi*L_W+:L_W])
      );
    end
  endgenerate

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
