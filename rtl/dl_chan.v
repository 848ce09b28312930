// Channel block unit
//
// A block passes three stages. The front stage reads and scales H and forms
// the Gram matrix, the factor stage runs LDL^H and the inverse while it
// broadcasts G to dl_las, and the result stage derives the per-layer values,
// sends the dl_soft broadcast and the SINR record and commits the dl_mf bank.
// Each stage hands its block to the next when that one is free, so up to
// three blocks are in flight and the slowest stage sets the pace. The three
// stages share one array of complex MACs.
`include "dl_defs.vh"

module dl_chan #(
    parameter N_STREAMS = 32,
    parameter N_LAYERS  = 16,
    parameter CHAN_MACS = 32
) (
    input wire clk,
    input wire rst_n,

    // Block command
    input wire blk_valid,
    output wire blk_ready,
    input wire [`DL_JOB_W-1:0] blk_job,
    // The cell travels with the command but nothing here depends on it
    input wire [`DL_CELL_W-1:0] blk_cell,
    input wire [`DL_LAYERS_W-1:0] blk_layers,
    input wire [`DL_STREAMS_W-1:0] blk_streams,
    input wire [`DL_QM_VEC_W-1:0] blk_qm,
    input wire [`DL_LAYER_MASK_W-1:0] blk_tp,
    input wire blk_mode,
    input wire [`DL_CAP_W-1:0] blk_cap,
    input wire [`DL_NOISE_W-1:0] blk_noise,
    input wire [`DL_HENTRY_W-1:0] blk_hentry,
    input wire [`DL_BLOCK_TILES_W-1:0] blk_ntiles,
    input wire [`DL_PRB_W-1:0] blk_block,

    // H store
    output wire chan_h_rd,
    output wire [`DL_HENTRY_W-1:0] chan_h_entry,
    output wire [`DL_CHAN_H_BEAT_W-1:0] chan_h_beat,
    input wire [`DL_DATA_W-1:0] chan_h_data,
    output wire hdone_valid,
    output wire [`DL_HENTRY_W-1:0] hdone_entry,

    // Block slot release
    input wire slot_free_valid,
    input wire [`DL_SLOT_W-1:0] slot_free_slot,

    // Job kill
    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // dl_las broadcast
    output wire lcf_valid,
    output wire [`DL_SLOT_W-1:0] lcf_slot,
    output wire [`DL_COORD_W-1:0] lcf_col,
    output wire [2*N_LAYERS*`DL_GZ_W-1:0] lcf_gcol,
    output wire [`DL_RCP_W-1:0] lcf_rcp_m,
    output wire [`DL_RCP_E_W-1:0] lcf_rcp_e,

    // dl_soft broadcast
    output wire scf_valid,
    output wire [`DL_SLOT_W-1:0] scf_slot,
    output wire [`DL_CHAN_LAYER_W-1:0] scf_layer,
    output wire [`DL_GZ_W-2:0] scf_gpp,
    output wire [`DL_RCP_W-1:0] scf_inv_mu_m,
    output wire [`DL_RCP_E_W-1:0] scf_inv_mu_e,
    output wire [`DL_RCP_W-1:0] scf_llr_m,
    output wire [`DL_SCALE_E_W-1:0] scf_llr_e,
    output wire [`DL_RCP_W-1:0] scf_inv_sigma2_m,
    output wire [`DL_RCP_E_W-1:0] scf_inv_sigma2_e,

    // SINR record
    output wire sinr_valid,
    input wire sinr_ready,
    output wire [`DL_JOB_W-1:0] sinr_job,
    output wire [`DL_PRB_W-1:0] sinr_block,
    output wire [`DL_CHAN_SINR_REC_W-1:0] sinr_data,

    // Singular block
    output wire chan_singular_valid,
    output wire [`DL_JOB_W-1:0] chan_singular_job,

    // dl_mf coefficient banks
    input wire [`DL_CHAN_BANKS-1:0] mfb_free,
    output wire mfh_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfh_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfh_wr_row,
    output wire mfh_wr_beat,
    output wire [`DL_DATA_W-1:0] mfh_wr_data,
    output wire mfg_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfg_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfg_wr_row,
    output wire [N_LAYERS*2*`DL_GZ_W+2*`DL_CHAN_C_EXP_W-1:0] mfg_wr_data,
    output wire mfa_wr_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfa_wr_bank,
    output wire [$clog2(N_LAYERS)-1:0] mfa_wr_row,
    output wire [N_LAYERS*2*`DL_A_W+`DL_CHAN_XSHIFT_W-1:0] mfa_wr_data,
    output wire mfb_done_valid,
    output wire [`DL_CHAN_BANK_W-1:0] mfb_done_bank,
    output wire [`DL_JOB_W-1:0] mfb_done_job,
    output wire [`DL_SLOT_W-1:0] mfb_done_slot,
    output wire [`DL_LAYERS_W-1:0] mfb_done_layers,
    output wire [`DL_QM_VEC_W-1:0] mfb_done_qm,
    output wire [`DL_LAYER_MASK_W-1:0] mfb_done_tp,
    output wire mfb_done_mode,
    output wire [`DL_CAP_W-1:0] mfb_done_cap,
    output wire [`DL_BLOCK_TILES_W-1:0] mfb_done_ntiles,
    output wire [`DL_PRB_W-1:0] mfb_done_block,
    output wire mfb_done_killed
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
  localparam A_W = `DL_CHAN_A_W;
  localparam FRAC_W = `DL_CHAN_FRAC_W;
  localparam RCP_IN_W = `DL_CHAN_RCP_IN_W;
  localparam SIGMA2_W = `DL_CHAN_SIGMA2_W;
  localparam BANK_W = `DL_CHAN_BANK_W;
  localparam SLOTS = `DL_NBLOCK_SLOTS;
  localparam COL_SHIFT_W = `DL_CHAN_COL_SHIFT_W;
  localparam SHIFT_W = `DL_CHAN_BLOCK_SHIFT_W;
  localparam C_EXP_W = `DL_CHAN_C_EXP_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam RCP_TAG_W = IDX_W + 3;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] F_IDLE = 2'd0, F_GRAM = 2'd1, F_FINAL = 2'd2, F_WAIT = 2'd3;
  localparam U_W = `DL_CHAN_U_W;
  localparam L_W = `DL_CHAN_L_W;
  localparam TERM_SHIFT_W = `DL_CHAN_SHIFT_W;
  localparam SOURCE_W = `DL_CHAN_SOURCE_W;
  localparam SLOTS_W = `DL_CHAN_SLOTS;
  localparam SPAN_W = `DL_CHAN_SPAN_W;
  localparam ARRAY_SUM_W = `DL_CHAN_LANE_W + IDX_W;
  // The factorization's tag is the widest: M_ij, the kind, row and column
  localparam TAG_W = 2 * GZ_W + 2 * IDX_W + 1;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] RK_PIVOT = 2'd0, RK_COEF = 2'd1, RK_POST = 2'd2;

  integer k;
  genvar gi;

  // Block slots
  reg [SLOTS-1:0] slot_busy_reg;
  reg [`DL_SLOT_W-1:0] free_slot;

  always @(*) begin
    free_slot = {`DL_SLOT_W{1'b0}};
    for (k = SLOTS - 1; k >= 0; k = k - 1) begin
      if (!slot_busy_reg[k]) begin
        free_slot = k[`DL_SLOT_W-1:0];
      end
    end
  end

  // Front stage: command, banks in round-robin order
  reg [STATE_W-1:0] f_state_reg;
  reg [BANK_W-1:0] bank_next_reg;
  reg final_started_reg;
  reg [IDX_W:0] final_row_reg;

  // At most three banks are held here, so the next one in order is never ours;
  // it is free once dl_mf has released it
  assign blk_ready = (f_state_reg == F_IDLE) && (slot_busy_reg != {SLOTS{1'b1}}) && mfb_free[bank_next_reg];
  wire accept = blk_valid && blk_ready;

  // Kill broadcast, registered on entry
  reg kill_valid_reg;
  reg [`DL_JOB_W-1:0] kill_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
    end else begin
      kill_valid_reg <= kill_valid;
    end
    kill_job_reg <= kill_job;
  end

  // Killed blocks
  //
  // The REs of a killed block are dropped on the way and never free its slot
  // in dl_soft, so we release the slot here instead. A slot is marked at the
  // kill unless dl_soft frees it in that cycle. It is released once its bank
  // commit has gone out and dl_mf has let the bank go, and by then the kill
  // has cleared every RE of the block from dl_las and dl_soft.
  reg [`DL_JOB_W-1:0] slot_job_reg[0:SLOTS-1];
  reg [BANK_W-1:0] slot_bank_reg[0:SLOTS-1];
  reg [SLOTS-1:0] slot_killed_reg;
  reg [SLOTS-1:0] slot_committed_reg;
  reg [SLOTS-1:0] slot_banked_reg;
  reg [SLOTS-1:0] soft_free;
  reg [SLOTS-1:0] kill_hit;
  reg [SLOTS-1:0] bank_gone;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      soft_free[k] = slot_free_valid && (slot_free_slot == k[`DL_SLOT_W-1:0]);
      kill_hit[k]  = kill_valid_reg && (slot_job_reg[k] == kill_job_reg);
      bank_gone[k] = mfb_free[slot_bank_reg[k]];
    end
  end

  wire [SLOTS-1:0] kill_release = slot_busy_reg & slot_killed_reg & slot_committed_reg & ~slot_banked_reg;
  wire [SLOTS-1:0] alloc = accept ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << free_slot) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] commit = mfb_done_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << mfb_done_slot) : {SLOTS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg <= {SLOTS{1'b0}};
      slot_killed_reg <= {SLOTS{1'b0}};
      slot_committed_reg <= {SLOTS{1'b0}};
      slot_banked_reg <= {SLOTS{1'b0}};
      bank_next_reg <= {BANK_W{1'b0}};
    end else begin
      slot_busy_reg <= (slot_busy_reg & ~soft_free & ~kill_release) | alloc;
      slot_killed_reg <= (slot_killed_reg & ~alloc) | (slot_busy_reg & kill_hit & ~soft_free & ~kill_release) |
          (alloc & {8{kill_valid_reg && (kill_job_reg == blk_job)}});
      slot_committed_reg <= (slot_committed_reg & ~alloc) | commit;
      slot_banked_reg <= (slot_banked_reg & ~bank_gone) | commit;
      if (accept) begin
        bank_next_reg <= bank_next_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      slot_job_reg[free_slot]  <= blk_job;
      slot_bank_reg[free_slot] <= bank_next_reg;
    end
  end

  assign mfb_done_killed = slot_killed_reg[mfb_done_slot] ||
      (kill_valid_reg && (kill_job_reg == mfb_done_job));

  reg [`DL_JOB_W-1:0] f_job_reg;
  reg [`DL_SLOT_W-1:0] f_slot_reg;
  reg [BANK_W-1:0] f_bank_reg;
  reg [`DL_LAYERS_W-1:0] f_layers_reg;
  reg [`DL_QM_VEC_W-1:0] f_qm_reg;
  reg [`DL_LAYER_MASK_W-1:0] f_tp_reg;
  reg f_mode_reg;
  reg [`DL_CAP_W-1:0] f_cap_reg;
  reg [`DL_NOISE_W-1:0] f_noise_reg;
  reg [`DL_HENTRY_W-1:0] f_hentry_reg;
  reg [`DL_BLOCK_TILES_W-1:0] f_ntiles_reg;
  reg [`DL_PRB_W-1:0] f_block_reg;

  always @(posedge clk) begin
    if (accept) begin
      f_job_reg <= blk_job;
      f_slot_reg <= free_slot;
      f_bank_reg <= bank_next_reg;
      f_layers_reg <= blk_layers;
      f_qm_reg <= blk_qm;
      f_tp_reg <= blk_tp;
      f_mode_reg <= blk_mode;
      f_cap_reg <= blk_cap;
      f_noise_reg <= blk_noise;
      f_hentry_reg <= blk_hentry;
      f_ntiles_reg <= blk_ntiles;
      f_block_reg <= blk_block;
    end
  end

  wire [IDX_W:0] f_count = f_layers_reg[IDX_W:0];

  // Channel load and Gram
  wire gram_done;
  wire [COL_SHIFT_W*N-1:0] col_shift;
  wire h_read_done;
  wire hs_valid;
  wire [IDX_W-1:0] hs_layer;
  wire hs_beat;
  wire [`DL_DATA_W/32*2*HS_W-1:0] hs_data;
  wire g_valid;
  wire [IDX_W-1:0] g_row;
  wire [IDX_W-1:0] g_col;
  wire [RAW_W-1:0] g_re;
  wire [RAW_W-1:0] g_im;
  wire gram_req;
  wire gram_two;
  wire gram_grant;
  wire gram_grant_two;
  wire [2*N*HS_W-1:0] gram_a_re;
  wire [2*N*HS_W-1:0] gram_a_im;
  wire [2*N*HS_W-1:0] gram_b_re;
  wire [2*N*HS_W-1:0] gram_b_im;
  wire [2*TAG_W-1:0] gram_tag;
  wire [SLOTS_W-1:0] array_valid;
  wire [SLOTS_W*SOURCE_W-1:0] array_source;
  wire [SLOTS_W*TAG_W-1:0] array_tag;
  wire [SLOTS_W*ARRAY_SUM_W-1:0] array_re;
  wire [SLOTS_W*ARRAY_SUM_W-1:0] array_im;
  wire [SLOTS_W-1:0] gram_back;
  wire [SLOTS_W-1:0] a_back;
  wire [SLOTS_W-1:0] ldl_back;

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
      .start(accept),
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

  assign hdone_valid  = h_read_done;
  assign hdone_entry  = f_hentry_reg;


  assign mfh_wr_valid = hs_valid;
  assign mfh_wr_bank  = f_bank_reg;
  assign mfh_wr_row   = hs_layer;
  assign mfh_wr_beat  = hs_beat;
  assign mfh_wr_data  = hs_data;

  // Raw Gram entries, one RAM per layer
  //
  // Word r of RAM m holds the entry of layers m and r from the upper triangle,
  // so entry (i, j) is written to RAM i and RAM j and every row of G reads one
  // word from each RAM. A row is read in the cycle before it is finalized. The
  // first F_FINAL cycle finalizes row 0 with a stale block shift and repeats
  // it, so that cycle takes the held word of an earlier read.
  wire raw_rd_en = f_state_reg == F_FINAL;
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
    end else if (accept) begin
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
  wire [WORD_W-1:0] sigma2_full = round_limit({{(WORD_W - `DL_NOISE_W) {1'b0}}, f_noise_reg}, sigma_shift, SIGMA2_MAX);

  // Shifted G, finalized one row per cycle with the entry shift 32 - k_i - k_j + s
  wire [N*2*GZ_W-1:0] final_data;
  wire [IDX_W-1:0] final_row = final_row_reg[IDX_W-1:0];
  wire final_go = (f_state_reg == F_FINAL) && (final_row_reg < N_COUNT);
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
          .RAW_W(RAW_W),
          .SHIFT_W(SHIFT_W)
      ) u_entry (
          .used(used),
          .upper(upper),
          .raw_re(raw_re),
          .raw_im(raw_im),
          .shift(entry_shift),
          .g_re(entry_re),
          .g_im(entry_im)
      );

      assign final_data[gi*2*GZ_W+:2*GZ_W] = {entry_im, entry_re};
    end
  endgenerate

  // G store, two blocks deep: the front stage fills one half while the
  // factor stage reads the other
  reg g_half_reg;
  reg l_half_reg;
  wire g_rd_en;
  wire [IDX_W-1:0] g_rd_row;
  wire [N*2*GZ_W-1:0] g_rd_data;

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
    end else if ((f_state_reg == F_FINAL) && (final_row_reg == 0) && !final_started_reg) begin
      gshift_reg <= level_any_reg ? level_max_reg - G_BITS : {SHIFT_W{1'b0}};
    end
  end

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lambda
      wire [LAMBDA_W-1:0] scaled;

      dl_chan_lambda #(
          .LAMBDA_W(LAMBDA_W),
          .SHIFT_W(SHIFT_W)
      ) u_lambda (
          .used(gi < f_count),
          .noise(f_noise_reg),
          .qm(f_qm_reg[2*gi+:2]),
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


  // Stage hand-over
  //
  // The factor stage hands its block on once the factors are done. A is then
  // formed on the factor stage's A array while the result stage takes it and
  // the next block is already being factored.
  reg  l_busy_reg;
  reg  l_start_reg;
  reg  p_start_reg;
  wire coef_done;
  wire ldl_factored;
  wire post_busy;
  wire to_factor = (f_state_reg == F_WAIT) && !l_busy_reg;
  wire l_finished = l_busy_reg && !l_start_reg && ldl_factored && coef_done;
  wire to_post = l_finished && !post_busy && !p_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      f_state_reg <= F_IDLE;
      final_row_reg <= {(IDX_W + 1) {1'b0}};
      final_started_reg <= 1'b0;
      l_busy_reg <= 1'b0;
      l_start_reg <= 1'b0;
      p_start_reg <= 1'b0;
      g_half_reg <= 1'b0;
      l_half_reg <= 1'b0;
    end else begin
      l_start_reg <= to_factor;
      p_start_reg <= to_post;
      case (f_state_reg)
        F_IDLE: begin
          if (accept) begin
            f_state_reg <= F_GRAM;
          end
        end
        F_GRAM: begin
          final_row_reg <= {(IDX_W + 1) {1'b0}};
          final_started_reg <= 1'b0;
          if (gram_done) begin
            f_state_reg <= F_FINAL;
          end
        end
        F_FINAL: begin
          final_started_reg <= 1'b1;
          if (final_row_reg == N_COUNT) begin
            f_state_reg <= F_WAIT;
          end else if (final_started_reg) begin
            final_row_reg <= final_row_reg + 1'b1;
          end
        end
        default: begin
          if (to_factor) begin
            f_state_reg <= F_IDLE;
          end
        end
      endcase
      if (to_factor) begin
        l_busy_reg <= 1'b1;
        g_half_reg <= !g_half_reg;
        l_half_reg <= g_half_reg;
      end else if (to_post) begin
        l_busy_reg <= 1'b0;
      end
    end
  end

  // Factor stage copies
  reg [N*LAMBDA_W-1:0] l_lambda_reg;
  reg [SIGMA2_W-1:0] l_sigma2_reg;
  reg signed [SHIFT_W-1:0] l_gshift_reg;
  reg [COL_SHIFT_W*N-1:0] l_col_shift_reg;
  reg [`DL_JOB_W-1:0] l_job_reg;
  reg [`DL_SLOT_W-1:0] l_slot_reg;
  reg [BANK_W-1:0] l_bank_reg;
  reg [`DL_LAYERS_W-1:0] l_layers_reg;
  reg [`DL_QM_VEC_W-1:0] l_qm_reg;
  reg [`DL_LAYER_MASK_W-1:0] l_tp_reg;
  reg l_mode_reg;
  reg [`DL_CAP_W-1:0] l_cap_reg;
  reg [`DL_BLOCK_TILES_W-1:0] l_ntiles_reg;
  reg [`DL_PRB_W-1:0] l_block_reg;

  always @(posedge clk) begin
    if (to_factor) begin
      l_lambda_reg <= lambda_reg;
      l_sigma2_reg <= sigma2_reg;
      l_gshift_reg <= gshift_reg;
      l_col_shift_reg <= col_shift;
      l_job_reg <= f_job_reg;
      l_slot_reg <= f_slot_reg;
      l_bank_reg <= f_bank_reg;
      l_layers_reg <= f_layers_reg;
      l_qm_reg <= f_qm_reg;
      l_tp_reg <= f_tp_reg;
      l_mode_reg <= f_mode_reg;
      l_cap_reg <= f_cap_reg;
      l_ntiles_reg <= f_ntiles_reg;
      l_block_reg <= f_block_reg;
    end
  end

  // Reciprocal unit: pivots first, then the factor stage, then the result stage
  wire ldl_rcp_valid;
  wire [RCP_IN_W-1:0] ldl_rcp_x;
  wire [IDX_W-1:0] ldl_rcp_index;
  wire coef_rcp_valid;
  wire [RCP_IN_W-1:0] coef_rcp_x;
  wire [IDX_W:0] coef_rcp_index;
  wire post_rcp_valid;
  wire [RCP_IN_W-1:0] post_rcp_x;
  wire [IDX_W:0] post_rcp_index;
  wire coef_grant = coef_rcp_valid && !ldl_rcp_valid;
  wire post_grant = post_rcp_valid && !ldl_rcp_valid && !coef_rcp_valid;
  wire rcp_out_valid;
  wire [M_W-1:0] rcp_out_m;
  wire [E_W-1:0] rcp_out_e;
  wire [RCP_TAG_W-1:0] rcp_out_tag;
  reg [RCP_IN_W-1:0] rcp_in_x;
  reg [RCP_TAG_W-1:0] rcp_in_tag;

  always @(*) begin
    if (ldl_rcp_valid) begin
      rcp_in_x   = ldl_rcp_x;
      rcp_in_tag = {RK_PIVOT, 1'b0, ldl_rcp_index};
    end else if (coef_rcp_valid) begin
      rcp_in_x   = coef_rcp_x;
      rcp_in_tag = {RK_COEF, coef_rcp_index};
    end else begin
      rcp_in_x   = post_rcp_x;
      rcp_in_tag = {RK_POST, post_rcp_index};
    end
  end

  dl_recip #(
      .IN_W (RCP_IN_W),
      .TAG_W(RCP_TAG_W)
  ) u_recip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ldl_rcp_valid || coef_grant || post_grant),
      .in_x(rcp_in_x),
      .in_tag(rcp_in_tag),
      .out_valid(rcp_out_valid),
      .out_m(rcp_out_m),
      .out_e(rcp_out_e),
      .out_tag(rcp_out_tag)
  );

  wire [KIND_W-1:0] rcp_out_kind = rcp_out_tag[RCP_TAG_W-1:IDX_W+1];

  // Factorization
  wire m_valid;
  wire [IDX_W-1:0] m_row;
  wire [N-1:0] dropped;
  wire [FRAC_W-1:0] a_frac;
  wire a_hold;
  wire a_valid;
  wire [IDX_W-1:0] a_row;
  wire [N*2*A_W-1:0] a_data;
  wire ldl_req;
  wire [SPAN_W-1:0] ldl_span;
  wire ldl_conj;
  wire [N*L_W-1:0] ldl_a_re;
  wire [N*L_W-1:0] ldl_a_im;
  wire [N*U_W-1:0] ldl_b_re;
  wire [N*U_W-1:0] ldl_b_im;
  wire [TAG_W-1:0] ldl_tag;
  wire a_req;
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
      .start(l_start_reg),
      .layers(l_layers_reg),
      .m_valid(m_valid),
      .m_row(m_row),
      .m_data(g_rd_data),
      .lambda(l_lambda_reg),
      .rcp_req_valid(ldl_rcp_valid),
      .rcp_req_x(ldl_rcp_x),
      .rcp_req_index(ldl_rcp_index),
      .rcp_valid(rcp_out_valid && (rcp_out_kind == RK_PIVOT)),
      .rcp_index(rcp_out_tag[IDX_W-1:0]),
      .rcp_m(rcp_out_m),
      .rcp_e(rcp_out_e),
      .factored(ldl_factored),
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
      .op_res_valid(|ldl_back),
      .op_res_tag(ldl_back[0] ? array_tag[TAG_W-1:0] : array_tag[2*TAG_W-1:TAG_W]),
      .op_res_re(ldl_back[0] ? array_re[ARRAY_SUM_W-1:0] : array_re[2*ARRAY_SUM_W-1:ARRAY_SUM_W]),
      .op_res_im(ldl_back[0] ? array_im[ARRAY_SUM_W-1:0] : array_im[2*ARRAY_SUM_W-1:ARRAY_SUM_W]),
      .a_start(p_start_reg),
      .a_hold(a_hold),
      .a_req(a_req),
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
      .a_res_valid(a_back),
      .a_res_tag(array_tag),
      .a_res_re(array_re),
      .a_res_im(array_im),
      .a_valid(a_valid),
      .a_row(a_row),
      .a_data(a_data)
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

  // The factorization's results come back in the slots of group 0
  generate
    for (gi = 0; gi < SLOTS_W; gi = gi + 1) begin : g_back
      wire [SOURCE_W-1:0] source = array_source[gi*SOURCE_W+:SOURCE_W];

      assign ldl_back[gi] = array_valid[gi] && (source == `DL_CHAN_SRC_LDL);
      assign a_back[gi] = array_valid[gi] && (source == `DL_CHAN_SRC_A);
      assign gram_back[gi] = array_valid[gi] && (source == `DL_CHAN_SRC_GRAM);
    end
  endgenerate

  wire [N*C_EXP_W-1:0] c_exp;
  wire [N*(GZ_W-1)-1:0] gpp;
  wire [M_W+E_W-1:0] inv_sigma2;

  dl_chan_coef #(
      .N_LAYERS(N_LAYERS)
  ) u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .start(l_start_reg),
      .layers(l_layers_reg),
      .qm(l_qm_reg),
      .g_rd_en(g_rd_en),
      .g_rd_row(g_rd_row),
      .g_rd_data(g_rd_data),
      .m_valid(m_valid),
      .m_row(m_row),
      .col_shift(l_col_shift_reg),
      .gshift(l_gshift_reg),
      .sigma2(l_sigma2_reg),
      .slot(l_slot_reg),
      .bank(l_bank_reg),
      .rcp_req_valid(coef_rcp_valid),
      .rcp_req_x(coef_rcp_x),
      .rcp_req_index(coef_rcp_index),
      .rcp_grant(coef_grant),
      .rcp_valid(rcp_out_valid && (rcp_out_kind == RK_COEF)),
      .rcp_index(rcp_out_tag[IDX_W:0]),
      .rcp_m(rcp_out_m),
      .rcp_e(rcp_out_e),
      .mfg_wr_valid(mfg_wr_valid),
      .mfg_wr_bank(mfg_wr_bank),
      .mfg_wr_row(mfg_wr_row),
      .mfg_wr_data(mfg_wr_data),
      .lcf_valid(lcf_valid),
      .lcf_slot(lcf_slot),
      .lcf_col(lcf_col),
      .lcf_gcol(lcf_gcol),
      .lcf_rcp_m(lcf_rcp_m),
      .lcf_rcp_e(lcf_rcp_e),
      .c_exp(c_exp),
      .gpp(gpp),
      .inv_sigma2(inv_sigma2),
      .done(coef_done)
  );

  // Result stage copies
  reg [`DL_JOB_W-1:0] p_job_reg;
  reg [`DL_SLOT_W-1:0] p_slot_reg;
  reg [BANK_W-1:0] p_bank_reg;
  reg [`DL_LAYERS_W-1:0] p_layers_reg;
  reg [`DL_QM_VEC_W-1:0] p_qm_reg;
  reg [`DL_LAYER_MASK_W-1:0] p_tp_reg;
  reg p_mode_reg;
  reg [`DL_CAP_W-1:0] p_cap_reg;
  reg [`DL_BLOCK_TILES_W-1:0] p_ntiles_reg;
  reg [`DL_PRB_W-1:0] p_block_reg;
  reg [N*LAMBDA_W-1:0] p_lambda_reg;
  reg [N-1:0] p_dropped_reg;
  reg [FRAC_W-1:0] p_a_frac_reg;
  reg [N*C_EXP_W-1:0] p_c_exp_reg;
  reg [N*(GZ_W-1)-1:0] p_gpp_reg;
  reg [M_W+E_W-1:0] p_inv_sigma2_reg;

  always @(posedge clk) begin
    if (to_post) begin
      p_job_reg <= l_job_reg;
      p_slot_reg <= l_slot_reg;
      p_bank_reg <= l_bank_reg;
      p_layers_reg <= l_layers_reg;
      p_qm_reg <= l_qm_reg;
      p_tp_reg <= l_tp_reg;
      p_mode_reg <= l_mode_reg;
      p_cap_reg <= l_cap_reg;
      p_ntiles_reg <= l_ntiles_reg;
      p_block_reg <= l_block_reg;
      p_lambda_reg <= l_lambda_reg;
      p_dropped_reg <= dropped;
      p_a_frac_reg <= a_frac;
      p_c_exp_reg <= c_exp;
      p_gpp_reg <= gpp;
      p_inv_sigma2_reg <= inv_sigma2;
    end
  end

  wire post_singular_valid;

  dl_chan_post #(
      .N_LAYERS(N_LAYERS)
  ) u_post (
      .clk(clk),
      .rst_n(rst_n),
      .start(p_start_reg),
      .job(p_job_reg),
      .slot(p_slot_reg),
      .bank(p_bank_reg),
      .layers(p_layers_reg),
      .qm(p_qm_reg),
      .tp(p_tp_reg),
      .mode(p_mode_reg),
      .cap(p_cap_reg),
      .ntiles(p_ntiles_reg),
      .block(p_block_reg),
      .lambda(p_lambda_reg),
      .dropped(p_dropped_reg),
      .a_frac(p_a_frac_reg),
      .a_valid(a_valid),
      .a_row(a_row),
      .a_data(a_data),
      .a_hold(a_hold),
      .c_exp(p_c_exp_reg),
      .gpp(p_gpp_reg),
      .inv_sigma2(p_inv_sigma2_reg),
      .busy(post_busy),
      .rcp_req_valid(post_rcp_valid),
      .rcp_req_x(post_rcp_x),
      .rcp_req_index(post_rcp_index),
      .rcp_grant(post_grant),
      .rcp_valid(rcp_out_valid && (rcp_out_kind == RK_POST)),
      .rcp_index(rcp_out_tag[IDX_W:0]),
      .rcp_m(rcp_out_m),
      .rcp_e(rcp_out_e),
      .mfa_wr_valid(mfa_wr_valid),
      .mfa_wr_bank(mfa_wr_bank),
      .mfa_wr_row(mfa_wr_row),
      .mfa_wr_data(mfa_wr_data),
      .scf_valid(scf_valid),
      .scf_slot(scf_slot),
      .scf_layer(scf_layer),
      .scf_gpp(scf_gpp),
      .scf_inv_mu_m(scf_inv_mu_m),
      .scf_inv_mu_e(scf_inv_mu_e),
      .scf_llr_m(scf_llr_m),
      .scf_llr_e(scf_llr_e),
      .scf_inv_sigma2_m(scf_inv_sigma2_m),
      .scf_inv_sigma2_e(scf_inv_sigma2_e),
      .sinr_valid(sinr_valid),
      .sinr_ready(sinr_ready),
      .sinr_job(sinr_job),
      .sinr_block(sinr_block),
      .sinr_data(sinr_data),
      .singular_valid(post_singular_valid),
      .mfb_done_valid(mfb_done_valid),
      .mfb_done_bank(mfb_done_bank),
      .mfb_done_job(mfb_done_job),
      .mfb_done_slot(mfb_done_slot),
      .mfb_done_layers(mfb_done_layers),
      .mfb_done_qm(mfb_done_qm),
      .mfb_done_tp(mfb_done_tp),
      .mfb_done_mode(mfb_done_mode),
      .mfb_done_cap(mfb_done_cap),
      .mfb_done_ntiles(mfb_done_ntiles),
      .mfb_done_block(mfb_done_block)
  );

  // Singular blocks of a killed job are not reported, because the job number
  // may already belong to the next job by the time the block gets here.
  reg chan_singular_valid_reg;
  reg [`DL_JOB_W-1:0] chan_singular_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chan_singular_valid_reg <= 1'b0;
    end else begin
      chan_singular_valid_reg <= post_singular_valid && !slot_killed_reg[p_slot_reg] &&
          !(kill_valid_reg && (kill_job_reg == p_job_reg));
    end
    chan_singular_job_reg <= p_job_reg;
  end

  assign chan_singular_valid = chan_singular_valid_reg;
  assign chan_singular_job   = chan_singular_job_reg;

endmodule
