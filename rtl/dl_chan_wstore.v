// W and V stores of dl_chan, two sets of one RAM per row
//
// Word w of row j holds columns 2w and 2w + 1 of W (or of V = D^-1 W). The
// factor stage writes and reads its own set, and the A rows read both stores
// of the other set at one word address. Row 0 has no entry left of the
// diagonal and no RAM.
`include "dl_defs.vh"

module dl_chan_wstore #(
    parameter N_LAYERS = 16
) (
    input wire clk,

    input wire w_set,
    input wire w_wr_en,
    input wire [$clog2(N_LAYERS)-1:0] w_wr_row,
    input wire [$clog2(N_LAYERS/2)-1:0] w_wr_word,
    input wire [4*`DL_CHAN_L_W-1:0] w_wr_data,
    input wire v_wr_en,
    input wire [$clog2(N_LAYERS)-1:0] v_wr_row,
    input wire [$clog2(N_LAYERS/2)-1:0] v_wr_word,
    input wire [4*`DL_CHAN_U_W-1:0] v_wr_data,

    input wire f_rd_en,
    input wire [$clog2(N_LAYERS/2)-1:0] f_rd_word,
    output wire [N_LAYERS*4*`DL_CHAN_L_W-1:0] f_w_data,

    input wire a_set,
    input wire a_rd_en,
    input wire [$clog2(N_LAYERS/2)-1:0] a_rd_word,
    output wire [N_LAYERS*4*`DL_CHAN_L_W-1:0] a_w_data,
    output wire [N_LAYERS*4*`DL_CHAN_U_W-1:0] a_v_data
);

  localparam N = N_LAYERS;
  localparam W_WORD_W = 4 * `DL_CHAN_L_W;
  localparam V_WORD_W = 4 * `DL_CHAN_U_W;

  wire [2*N*W_WORD_W-1:0] w_rd_data;
  wire [2*N*V_WORD_W-1:0] v_rd_data;

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_set
      wire a_here = a_rd_en && (a_set == gi);
      wire f_here = w_set == gi;

      assign w_rd_data[gi*N*W_WORD_W+:W_WORD_W] = {W_WORD_W{1'b0}};
      assign v_rd_data[gi*N*V_WORD_W+:V_WORD_W] = {V_WORD_W{1'b0}};

      for (gj = 1; gj < N; gj = gj + 1) begin : g_row
        localparam DEPTH = ((gj + 1) / 2 < 2) ? 2 : (gj + 1) / 2;
        localparam AW = $clog2(DEPTH);
        wire [$clog2(N/2)-1:0] w_rd_word = a_here ? a_rd_word : f_rd_word;

        dl_ram_1r1w #(
            .WIDTH(W_WORD_W),
            .DEPTH(DEPTH)
        ) u_w_ram (
            .clk(clk),
            .wr_en(f_here && w_wr_en && (w_wr_row == gj)),
            .wr_addr(w_wr_word[AW-1:0]),
            .wr_data(w_wr_data),
            .rd_en(a_here || (f_here && f_rd_en)),
            .rd_addr(w_rd_word[AW-1:0]),
            .rd_data(w_rd_data[(gi*N+gj)*W_WORD_W+:W_WORD_W])
        );

        dl_ram_1r1w #(
            .WIDTH(V_WORD_W),
            .DEPTH(DEPTH)
        ) u_v_ram (
            .clk(clk),
            .wr_en(f_here && v_wr_en && (v_wr_row == gj)),
            .wr_addr(v_wr_word[AW-1:0]),
            .wr_data(v_wr_data),
            .rd_en(a_here),
            .rd_addr(a_rd_word[AW-1:0]),
            .rd_data(v_rd_data[(gi*N+gj)*V_WORD_W+:V_WORD_W])
        );
      end
    end
  endgenerate

  assign f_w_data = w_rd_data[w_set*N*W_WORD_W+:N*W_WORD_W];
  assign a_w_data = w_rd_data[a_set*N*W_WORD_W+:N*W_WORD_W];
  assign a_v_data = v_rd_data[a_set*N*V_WORD_W+:N*V_WORD_W];

endmodule
