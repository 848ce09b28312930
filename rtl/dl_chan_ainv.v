// A = W^H D^-1 W of dl_chan, one row at a time, two entries per cycle
//
// Each cycle brings word w of every W row, that is columns 2w and 2w + 1 of
// W, one cycle after the read was issued. The first word of a row holds
// column l itself, which we keep for the rest of the row. The two term units
// return conj(A_lm), and the row goes out whole once its last pair is back.
`include "dl_defs.vh"

module dl_chan_ainv #(
    parameter N_LAYERS = 16,
    parameter L_W = 26,
    parameter A_W = 48
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire [$clog2(N_LAYERS)-1:0] in_row,
    input wire [$clog2(N_LAYERS/2)-1:0] in_word,
    input wire in_first,
    input wire in_last,
    input wire [N_LAYERS*4*L_W-1:0] w_data,
    input wire [N_LAYERS-1:0] keep,
    input wire [N_LAYERS*`DL_RCP_W-1:0] scale,
    input wire [N_LAYERS*`DL_CHAN_SHIFT_W-1:0] shift,

    output wire out_valid,
    output wire [$clog2(N_LAYERS)-1:0] out_row,
    output wire [N_LAYERS*2*A_W-1:0] out_data
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam WORD_W = $clog2(N_LAYERS / 2);
  localparam ENTRY_W = 2 * L_W;
  localparam TAG_W = 1 + IDX_W + WORD_W;
  // W_kk is one in Q7.18
  localparam [L_W-1:0] W_ONE = 1 << `DL_CHAN_L_FRAC;

  genvar gi;

  function automatic [N-1:0] from;
    input [IDX_W-1:0] limit;
    integer b;
    begin
      for (b = 0; b < N; b = b + 1) begin
        from[b] = b >= limit;
      end
    end
  endfunction

  // Request matching the W word on w_data
  reg word_valid_reg;
  reg [IDX_W-1:0] word_row_reg;
  reg [WORD_W-1:0] word_reg;
  reg word_first_reg;
  reg word_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= in_valid;
    end
    word_row_reg   <= in_row;
    word_reg       <= in_word;
    word_first_reg <= in_first;
    word_last_reg  <= in_last;
  end

  wire [IDX_W-1:0] col_even = {word_reg, 1'b0};
  wire [IDX_W-1:0] col_odd = {word_reg, 1'b1};
  wire [N-1:0] even_terms = keep & from (word_row_reg) & from (col_even);
  wire [N-1:0] odd_terms = keep & from (word_row_reg) & from (col_odd);

  // Column l of W, entry k from row k, and the masked term operands
  reg [N*ENTRY_W-1:0] column_reg;
  wire [N*L_W-1:0] even_a_re;
  wire [N*L_W-1:0] even_a_im;
  wire [N*L_W-1:0] even_b_re;
  wire [N*L_W-1:0] even_b_im;
  wire [N*L_W-1:0] odd_a_re;
  wire [N*L_W-1:0] odd_a_im;
  wire [N*L_W-1:0] odd_b_re;
  wire [N*L_W-1:0] odd_b_im;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lane
      wire [ENTRY_W-1:0] even = w_data[gi*4*L_W+:ENTRY_W];
      wire [ENTRY_W-1:0] odd = w_data[gi*4*L_W+ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] own = word_row_reg[0] ? odd : even;
      wire [ENTRY_W-1:0] column = word_first_reg ? own : column_reg[gi*ENTRY_W+:ENTRY_W];
      wire [ENTRY_W-1:0] a = (gi == word_row_reg) ? {{L_W{1'b0}}, W_ONE} : column;
      // Terms k >= max(l, m) of kept pivots only
      wire even_keep = even_terms[gi];
      wire odd_keep = odd_terms[gi];
      wire [ENTRY_W-1:0] even_b = (gi == col_even) ? {{L_W{1'b0}}, W_ONE} : even;
      wire [ENTRY_W-1:0] odd_b = (gi == col_odd) ? {{L_W{1'b0}}, W_ONE} : odd;

      always @(posedge clk) begin
        if (word_valid_reg && word_first_reg) begin
          column_reg[gi*ENTRY_W+:ENTRY_W] <= own;
        end
      end

      assign even_a_re[gi*L_W+:L_W] = even_keep ? a[L_W-1:0] : {L_W{1'b0}};
      assign even_a_im[gi*L_W+:L_W] = even_keep ? a[ENTRY_W-1:L_W] : {L_W{1'b0}};
      assign even_b_re[gi*L_W+:L_W] = even_keep ? even_b[L_W-1:0] : {L_W{1'b0}};
      assign even_b_im[gi*L_W+:L_W] = even_keep ? even_b[ENTRY_W-1:L_W] : {L_W{1'b0}};
      assign odd_a_re[gi*L_W+:L_W]  = odd_keep ? a[L_W-1:0] : {L_W{1'b0}};
      assign odd_a_im[gi*L_W+:L_W]  = odd_keep ? a[ENTRY_W-1:L_W] : {L_W{1'b0}};
      assign odd_b_re[gi*L_W+:L_W]  = odd_keep ? odd_b[L_W-1:0] : {L_W{1'b0}};
      assign odd_b_im[gi*L_W+:L_W]  = odd_keep ? odd_b[ENTRY_W-1:L_W] : {L_W{1'b0}};
    end
  endgenerate

  wire even_valid;
  wire odd_valid;
  wire [TAG_W-1:0] even_tag;
  wire [TAG_W-1:0] odd_tag;
  wire [A_W-1:0] even_re;
  wire [A_W-1:0] even_im;
  wire [A_W-1:0] odd_re;
  wire [A_W-1:0] odd_im;

  dl_chan_aterm #(
      .N_LAYERS(N_LAYERS),
      .L_W(L_W),
      .A_W(A_W),
      .TAG_W(TAG_W)
  ) u_even (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(word_valid_reg),
      .in_tag({word_last_reg, word_row_reg, word_reg}),
      .in_a_re(even_a_re),
      .in_a_im(even_a_im),
      .in_b_re(even_b_re),
      .in_b_im(even_b_im),
      .in_scale(scale),
      .in_shift(shift),
      .out_valid(even_valid),
      .out_tag(even_tag),
      .out_re(even_re),
      .out_im(even_im)
  );

  dl_chan_aterm #(
      .N_LAYERS(N_LAYERS),
      .L_W(L_W),
      .A_W(A_W),
      .TAG_W(TAG_W)
  ) u_odd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(word_valid_reg),
      .in_tag({word_last_reg, word_row_reg, word_reg}),
      .in_a_re(odd_a_re),
      .in_a_im(odd_a_im),
      .in_b_re(odd_b_re),
      .in_b_im(odd_b_im),
      .in_scale(scale),
      .in_shift(shift),
      .out_valid(odd_valid),
      .out_tag(odd_tag),
      .out_re(odd_re),
      .out_im(odd_im)
  );

  // Row assembly, A_lm = conj of the unit result
  wire [WORD_W-1:0] back_word = even_tag[WORD_W-1:0];
  wire [IDX_W-1:0] back_row = even_tag[WORD_W+:IDX_W];
  wire back_last = even_tag[TAG_W-1];
  wire [A_W-1:0] even_im_neg = -even_im;
  wire [A_W-1:0] odd_im_neg = -odd_im;
  reg [N*2*A_W-1:0] row_reg;
  reg row_valid_reg;
  reg [IDX_W-1:0] row_index_reg;

  generate
    for (gi = 0; gi < N / 2; gi = gi + 1) begin : g_pair
      always @(posedge clk) begin
        if (even_valid && (back_word == gi)) begin
          row_reg[gi*4*A_W+:4*A_W] <= {odd_im_neg, odd_re, even_im_neg, even_re};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      row_valid_reg <= 1'b0;
    end else begin
      row_valid_reg <= even_valid && back_last;
    end
    row_index_reg <= back_row;
  end

  assign out_valid = row_valid_reg;
  assign out_row   = row_index_reg;
  assign out_data  = row_reg;

endmodule
