// Front stage of dl_chan: channel load, Gram matrix, block shift and G store
//
// dl_chan_gram reads and scales H and forms the raw Gram entries on the MAC
// array, which wait in one RAM per layer until the block shift is known. The
// front stage of dl_chan then finalizes one row of G per cycle into the G
// store, which holds two blocks, and we take the regularizer and the noise
// word to G units on the way.
`include "dl_defs.vh"

module dl_chan_front #(
    parameter N_STREAMS = 32,
    parameter N_LAYERS = 16,
    parameter TAG_W = 57
) (
    input wire clk,
    input wire rst_n,

    // Block command
    input wire start,
    input wire [`DL_LAYERS_W-1:0] blk_layers,
    input wire [`DL_STREAMS_W-1:0] blk_streams,
    input wire [`DL_QM_VEC_W-1:0] blk_qm,
    input wire [`DL_HENTRY_W-1:0] blk_hentry,
    input wire [`DL_NOISE_W-1:0] blk_noise,

    // Row finalization, driven by the front-stage state of dl_chan
    input wire final_phase,
    input wire [$clog2(N_LAYERS):0] final_row_next,
    input wire final_started_reg,
    input wire g_half_reg,
    input wire l_half_reg,

    // H store
    output wire chan_h_rd,
    output wire [`DL_HENTRY_W-1:0] chan_h_entry,
    output wire [`DL_CHAN_H_BEAT_W-1:0] chan_h_beat,
    input wire [`DL_DATA_W-1:0] chan_h_data,
    output wire h_read_done,
    output wire gram_done,
    output wire [`DL_CHAN_COL_SHIFT_W*N_LAYERS-1:0] col_shift,
    output wire hs_valid,
    output wire [$clog2(N_LAYERS)-1:0] hs_layer,
    output wire hs_beat,
    output wire [`DL_DATA_W/32*2*`DL_HS_W-1:0] hs_data,

    // Gram passes on the MAC array
    output wire gram_req,
    output wire gram_two,
    input wire gram_grant,
    input wire gram_grant_two,
    output wire [2*N_LAYERS*`DL_HS_W-1:0] gram_a_re,
    output wire [2*N_LAYERS*`DL_HS_W-1:0] gram_a_im,
    output wire [2*N_LAYERS*`DL_HS_W-1:0] gram_b_re,
    output wire [2*N_LAYERS*`DL_HS_W-1:0] gram_b_im,
    output wire [2*TAG_W-1:0] gram_tag,
    input wire [`DL_CHAN_SLOTS-1:0] gram_back,
    input wire [`DL_CHAN_SLOTS*TAG_W-1:0] array_tag,
    input wire [`DL_CHAN_SLOTS*(`DL_CHAN_LANE_W+$clog2(N_LAYERS))-1:0] array_re,
    input wire [`DL_CHAN_SLOTS*(`DL_CHAN_LANE_W+$clog2(N_LAYERS))-1:0] array_im,

    // G store read port of the factor stage, and the block values
    input wire g_rd_en,
    input wire [$clog2(N_LAYERS)-1:0] g_rd_row,
    output wire [N_LAYERS*2*`DL_GZ_W-1:0] g_rd_data,
    output wire signed [`DL_CHAN_BLOCK_SHIFT_W-1:0] gshift,
    output wire [N_LAYERS*`DL_CHAN_LAMBDA_W-1:0] lambda,
    output wire [`DL_CHAN_SIGMA2_W-1:0] sigma2
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam [31:0] N_WORD = N_LAYERS;
  localparam [IDX_W:0] N_COUNT = N_WORD[IDX_W:0];
  localparam GZ_W = `DL_GZ_W;
  localparam HS_W = `DL_HS_W;
  localparam RAW_W = `DL_CHAN_RAW_W;
  localparam LAMBDA_W = `DL_CHAN_LAMBDA_W;
  localparam LAMBDA_FRAC = `DL_CHAN_LAMBDA_FRAC;
  localparam SIGMA2_W = `DL_CHAN_SIGMA2_W;
  localparam COL_SHIFT_W = `DL_CHAN_COL_SHIFT_W;
  localparam SHIFT_W = `DL_CHAN_BLOCK_SHIFT_W;
  localparam ARRAY_SUM_W = `DL_CHAN_LANE_W + IDX_W;

  genvar gi;

  // Block copies and the row counter
  // They repeat registers of dl_chan, loaded in the same cycles, because the
  // regularizer and the row rounding behind them take most of a cycle and
  // would not fit behind the port budgets of the front-stage block.
  reg [IDX_W:0] layers_reg;
  reg [2*N-1:0] qm_reg;
  reg [`DL_NOISE_W-1:0] noise_reg;
  reg [IDX_W:0] final_row_reg;

  always @(posedge clk) begin
    if (start) begin
      layers_reg <= blk_layers[IDX_W:0];
      qm_reg <= blk_qm[2*N-1:0];
      noise_reg <= blk_noise;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      final_row_reg <= {(IDX_W + 1) {1'b0}};
    end else begin
      final_row_reg <= final_row_next;
    end
  end

  wire [IDX_W:0] f_count = layers_reg;

  // Channel load and Gram
  wire g_valid;
  wire [IDX_W-1:0] g_row;
  wire [IDX_W-1:0] g_col;
  wire [RAW_W-1:0] g_re;
  wire [RAW_W-1:0] g_im;

  dl_chan_gram #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS(N_LAYERS),
      .HS_W(HS_W),
      .SUM_W(RAW_W),
      .TAG_W(TAG_W),
      .ARRAY_SUM_W(ARRAY_SUM_W)
  ) u_gram (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .layers(blk_layers),
      .streams(blk_streams),
      .qm(blk_qm),
      .hentry(blk_hentry),
      .chan_h_rd(chan_h_rd),
      .chan_h_entry(chan_h_entry),
      .chan_h_beat(chan_h_beat),
      .chan_h_data(chan_h_data),
      .h_read_done(h_read_done),
      .col_shift(col_shift),
      .hs_valid(hs_valid),
      .hs_layer(hs_layer),
      .hs_beat(hs_beat),
      .hs_data(hs_data),
      .mac_req(gram_req),
      .mac_two(gram_two),
      .mac_grant(gram_grant),
      .mac_grant_two(gram_grant_two),
      .mac_a_re(gram_a_re),
      .mac_a_im(gram_a_im),
      .mac_b_re(gram_b_re),
      .mac_b_im(gram_b_im),
      .mac_tag(gram_tag),
      .mac_res_valid(gram_back),
      .mac_res_tag(array_tag),
      .mac_res_re(array_re),
      .mac_res_im(array_im),
      .g_valid(g_valid),
      .g_row(g_row),
      .g_col(g_col),
      .g_re(g_re),
      .g_im(g_im),
      .done(gram_done)
  );




  // Raw Gram entries, one RAM per layer
  //
  // Word r of RAM m holds the entry of layers m and r from the upper triangle,
  // so entry (i, j) is written to RAM i and RAM j and every row of G reads one
  // word from each RAM. A row is read in the cycle before it is finalized. The
  // first F_FINAL cycle finalizes row 0 with a stale block shift and repeats
  // it, so that cycle takes the held word of an earlier read.
  wire raw_rd_en = final_phase;
  wire [IDX_W-1:0] raw_rd_row = final_row_reg[IDX_W-1:0] + {{(IDX_W - 1) {1'b0}}, final_started_reg};
  wire [N*2*RAW_W-1:0] raw_row;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_raw
      wire column_write = g_col == gi;

      dl_ram_1r1w #(
          .WIDTH(2 * RAW_W),
          .DEPTH(N)
      ) u_raw (
          .clk(clk),
          .wr_en(g_valid && ((g_row == gi) || column_write)),
          .wr_addr(column_write ? g_row : g_col),
          .wr_data({g_im, g_re}),
          .rd_en(raw_rd_en),
          .rd_addr(raw_rd_row),
          .rd_data(raw_row[gi*2*RAW_W+:2*RAW_W])
      );
    end
  endgenerate

  // Block shift, regularizer and noise
  localparam WORD_W = 64;
  localparam WIDE_W = 160;
  localparam LENGTH_W = 7;
  localparam signed [SHIFT_W-1:0] LEVEL_NONE = {1'b1, {(SHIFT_W - 1) {1'b0}}};
  // G units are 2^-32 of the scaled Gram, and G keeps 22 bits of magnitude
  localparam signed [SHIFT_W-1:0] GRAM_FRAC = 32;
  localparam signed [SHIFT_W-1:0] G_BITS = `DL_GZ_W - 2;
  localparam signed [SHIFT_W-1:0] NOISE_FRAC = `DL_NOISE_FRAC;
  // P_l carries 20 fraction bits
  localparam signed [SHIFT_W-1:0] POWER_FRAC = 20;
  localparam [WORD_W-1:0] SIGMA2_MAX = {{(WORD_W - SIGMA2_W + 1) {1'b0}}, {(SIGMA2_W - 1) {1'b1}}};

  function automatic [LENGTH_W-1:0] bit_length;
    input [WORD_W-1:0] value;
    integer b;
    begin
      bit_length = {LENGTH_W{1'b0}};
      for (b = 0; b < WORD_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[LENGTH_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // sat(rnd(v, k), limit) of a non-negative value, left shift for k <= 0
  function automatic [WORD_W-1:0] round_limit;
    input [WORD_W-1:0] value;
    input signed [SHIFT_W-1:0] shift;
    input [WORD_W-1:0] limit;
    reg [WIDE_W-1:0] wide;
    begin
      if (shift <= 0) begin
        wide = {{(WIDE_W - WORD_W) {1'b0}}, value} << (-shift);
      end else begin
        wide = ({{(WIDE_W - WORD_W) {1'b0}}, value} + ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (shift - 1))) >> shift;
      end
      round_limit = (wide > {{(WIDE_W - WORD_W) {1'b0}}, limit}) ? limit : wide[WORD_W-1:0];
    end
  endfunction

  // s = max over used layers of bitlen(Gram_ll) + 2 k_l - 32, minus 22
  // The maximum is kept as the diagonals arrive, so no compare chain over
  // all layers sits in front of the block shift.
  wire [COL_SHIFT_W-1:0] g_col_shift = col_shift[COL_SHIFT_W*g_col+:COL_SHIFT_W];
  wire signed [SHIFT_W-1:0] g_level = $signed(
      {{(SHIFT_W - LENGTH_W) {1'b0}}, bit_length({{(WORD_W - RAW_W) {1'b0}}, g_re})}
  ) + 2 * $signed(
      {{(SHIFT_W - COL_SHIFT_W) {g_col_shift[COL_SHIFT_W-1]}}, g_col_shift}
  ) - GRAM_FRAC;
  wire g_level_valid = g_valid && (g_row == g_col) && (g_re != {RAW_W{1'b0}});
  reg signed [SHIFT_W-1:0] level_max_reg;
  reg level_any_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_max_reg <= LEVEL_NONE;
      level_any_reg <= 1'b0;
    end else if (start) begin
      level_max_reg <= LEVEL_NONE;
      level_any_reg <= 1'b0;
    end else if (g_level_valid && (g_level > level_max_reg)) begin
      level_max_reg <= g_level;
      level_any_reg <= 1'b1;
    end
  end

  reg signed [SHIFT_W-1:0] gshift_reg;
  reg [N*LAMBDA_W-1:0] lambda_reg;
  reg [SIGMA2_W-1:0] sigma2_reg;
  wire signed [SHIFT_W-1:0] sigma_shift = NOISE_FRAC + gshift_reg;
  wire signed [SHIFT_W-1:0] lambda_shift = POWER_FRAC + NOISE_FRAC - LAMBDA_FRAC + gshift_reg;
  wire [WORD_W-1:0] sigma2_full = round_limit(
      {{(WORD_W - `DL_NOISE_W) {1'b0}}, noise_reg}, sigma_shift, SIGMA2_MAX
  );

  // Shifted G, finalized one row per cycle with the entry shift 32 - k_i - k_j + s
  wire [N*2*GZ_W-1:0] final_data;
  wire [IDX_W-1:0] final_row = final_row_reg[IDX_W-1:0];
  wire final_go = final_phase && (final_row_reg < N_COUNT);
  wire signed [COL_SHIFT_W-1:0] final_row_shift = col_shift[COL_SHIFT_W*final_row+:COL_SHIFT_W];

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_final
      wire upper = gi >= final_row;
      wire [RAW_W-1:0] raw_re = raw_row[gi*2*RAW_W+:RAW_W];
      wire [RAW_W-1:0] raw_im = raw_row[gi*2*RAW_W+RAW_W+:RAW_W];
      wire used = (gi < f_count) && (final_row_reg < f_count);
      wire signed [SHIFT_W-1:0] entry_shift = GRAM_FRAC - $signed(
          {{(SHIFT_W - COL_SHIFT_W) {final_row_shift[COL_SHIFT_W-1]}}, final_row_shift}
      ) - $signed(
          {{(SHIFT_W - COL_SHIFT_W) {col_shift[COL_SHIFT_W*gi+COL_SHIFT_W-1]}}, col_shift[COL_SHIFT_W*gi+:COL_SHIFT_W]}
      ) + gshift_reg;
      wire [GZ_W-1:0] entry_re;
      wire [GZ_W-1:0] entry_im;

      dl_chan_gentry #(
          .RAW_W  (RAW_W),
          .SHIFT_W(SHIFT_W)
      ) u_entry (
          .used  (used),
          .upper (upper),
          .raw_re(raw_re),
          .raw_im(raw_im),
          .shift (entry_shift),
          .g_re  (entry_re),
          .g_im  (entry_im)
      );

      assign final_data[gi*2*GZ_W+:2*GZ_W] = {entry_im, entry_re};
    end
  endgenerate

  // G store, two blocks deep: the front stage fills one half while the
  // factor stage reads the other

  dl_ram_1r1w #(
      .WIDTH(N * 2 * GZ_W),
      .DEPTH(2 * N)
  ) u_g_store (
      .clk(clk),
      .wr_en(final_go),
      .wr_addr({g_half_reg, final_row}),
      .wr_data(final_data),
      .rd_en(g_rd_en),
      .rd_addr({l_half_reg, g_rd_row}),
      .rd_data(g_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      gshift_reg <= {SHIFT_W{1'b0}};
    end else if (final_phase && (final_row_reg == 0) && !final_started_reg) begin
      gshift_reg <= level_any_reg ? level_max_reg - G_BITS : {SHIFT_W{1'b0}};
    end
  end

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lambda
      wire [LAMBDA_W-1:0] scaled;

      dl_chan_lambda #(
          .LAMBDA_W(LAMBDA_W),
          .SHIFT_W (SHIFT_W)
      ) u_lambda (
          .used(gi < f_count),
          .noise(noise_reg),
          .qm(qm_reg[2*gi+:2]),
          .shift(lambda_shift),
          .lambda(scaled)
      );

      always @(posedge clk) begin
        if (final_go && (final_row_reg == 0)) begin
          lambda_reg[gi*LAMBDA_W+:LAMBDA_W] <= scaled;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (final_go && (final_row_reg == 0)) begin
      sigma2_reg <= (sigma2_full == {WORD_W{1'b0}}) ? {{(SIGMA2_W - 1) {1'b0}}, 1'b1} : sigma2_full[SIGMA2_W-1:0];
    end
  end

  assign gshift = gshift_reg;
  assign lambda = lambda_reg;
  assign sigma2 = sigma2_reg;

endmodule
