// Entries of one row of W for the two A terms in flight, masked to kept pivots
`include "dl_defs.vh"

module dl_chan_wsel #(
    parameter N_LAYERS = 16,
    parameter L_W = 26
) (
    input wire [N_LAYERS*L_W-1:0] row_re,
    input wire [N_LAYERS*L_W-1:0] row_im,
    input wire [$clog2(N_LAYERS)-1:0] first_row,
    input wire [$clog2(N_LAYERS)-1:0] first_col,
    input wire [$clog2(N_LAYERS)-1:0] second_row,
    input wire [$clog2(N_LAYERS)-1:0] second_col,
    input wire first_keep,
    input wire first_row_hit,
    input wire first_col_hit,
    input wire second_keep,
    input wire second_row_hit,
    input wire second_col_hit,

    output wire [L_W-1:0] first_a_re,
    output wire [L_W-1:0] first_a_im,
    output wire [L_W-1:0] first_b_re,
    output wire [L_W-1:0] first_b_im,
    output wire [L_W-1:0] second_a_re,
    output wire [L_W-1:0] second_a_im,
    output wire [L_W-1:0] second_b_re,
    output wire [L_W-1:0] second_b_im
);

  // W_kk is one in Q7.18
  localparam [L_W-1:0] W_ONE = 1 << `DL_CHAN_L_FRAC;
  localparam [L_W-1:0] ZERO = {L_W{1'b0}};

  function automatic [2*L_W-1:0] pick;
    input keep;
    input hit;
    input [L_W-1:0] value_re;
    input [L_W-1:0] value_im;
    begin
      if (!keep) begin
        pick = {ZERO, ZERO};
      end else if (hit) begin
        pick = {ZERO, W_ONE};
      end else begin
        pick = {value_im, value_re};
      end
    end
  endfunction

  assign {first_a_im, first_a_re} = pick(
      first_keep, first_row_hit, row_re[first_row*L_W+:L_W], row_im[first_row*L_W+:L_W]
  );
  assign {first_b_im, first_b_re} = pick(
      first_keep, first_col_hit, row_re[first_col*L_W+:L_W], row_im[first_col*L_W+:L_W]
  );
  assign {second_a_im, second_a_re} = pick(
      second_keep, second_row_hit, row_re[second_row*L_W+:L_W], row_im[second_row*L_W+:L_W]
  );
  assign {second_b_im, second_b_re} = pick(
      second_keep, second_col_hit, row_re[second_col*L_W+:L_W], row_im[second_col*L_W+:L_W]
  );

endmodule
