// Per-RE matched filter, MMSE estimate, slice and starting residual
//
// The MAC array takes one IQ beat of 16 streams per cycle for c = Hs^H y and
// one cycle per RE for x = A c~, so an RE of 32 streams costs three array
// cycles. For las jobs with transform-precoded layers a fourth cycle forms
// G_T x_T. Each RE holds one of eight contexts from its first beat until it
// leaves in order on mre_*, with its widest words (c, G_T x_T and z0) in
// RAMs, and G d0 runs on a separate array of constellation multipliers.
// Coefficients come from dl_chan into four banks that are filled and drained
// in round-robin order, so tiles pair with blocks in commit order.
`include "dl_defs.vh"

module dl_mf #(
    parameter N_LAYERS = 16,
    parameter MF_ROWS  = 16
) (
    input wire clk,
    input wire rst_n,

    // Coefficient banks from dl_chan
    output wire [`DL_CHAN_BANKS-1:0] mfb_free,
    input wire mfh_wr_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfh_wr_bank,
    input wire [$clog2(N_LAYERS)-1:0] mfh_wr_row,
    input wire mfh_wr_beat,
    input wire [`DL_DATA_W-1:0] mfh_wr_data,
    input wire mfg_wr_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfg_wr_bank,
    input wire [$clog2(N_LAYERS)-1:0] mfg_wr_row,
    input wire [N_LAYERS*2*`DL_GZ_W+2*`DL_CHAN_C_EXP_W-1:0] mfg_wr_data,
    input wire mfa_wr_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfa_wr_bank,
    input wire [$clog2(N_LAYERS)-1:0] mfa_wr_row,
    input wire [N_LAYERS*2*`DL_A_W+`DL_CHAN_XSHIFT_W-1:0] mfa_wr_data,
    input wire mfb_done_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfb_done_bank,
    input wire [`DL_JOB_W-1:0] mfb_done_job,
    input wire [`DL_SLOT_W-1:0] mfb_done_slot,
    input wire [`DL_LAYERS_W-1:0] mfb_done_layers,
    input wire [`DL_QM_VEC_W-1:0] mfb_done_qm,
    input wire [`DL_LAYER_MASK_W-1:0] mfb_done_tp,
    input wire mfb_done_mode,
    input wire [`DL_CAP_W-1:0] mfb_done_cap,
    input wire [`DL_BLOCK_TILES_W-1:0] mfb_done_ntiles,
    input wire mfb_done_killed,

    // IQ beats from dl_tile
    input wire iq_valid,
    output wire iq_ready,
    input wire [`DL_DATA_W-1:0] iq_data,
    input wire iq_first,
    input wire iq_last,
    input wire [`DL_RE_W-1:0] iq_re,
    input wire iq_tile_last_re,
    input wire [`DL_JOB_W-1:0] iq_job,
    input wire [`DL_TAG_W-1:0] iq_tag,

    // REs to dl_las
    output wire mre_valid,
    input wire mre_ready,
    output wire [`DL_JOB_W-1:0] mre_job,
    output wire [`DL_SLOT_W-1:0] mre_slot,
    output wire [`DL_TAG_W-1:0] mre_tag,
    output wire [`DL_RE_W-1:0] mre_re,
    output wire mre_mode,
    output wire [`DL_LAYER_MASK_W-1:0] mre_tp,
    output wire [`DL_QM_VEC_W-1:0] mre_qm,
    output wire [`DL_LAYERS_W-1:0] mre_layers,
    output wire [`DL_CAP_W-1:0] mre_cap,
    output wire mre_last_of_block,
    output wire mre_last_of_tile,
    output wire [2*N_LAYERS*`DL_Z_W-1:0] mre_z,
    output wire [2*N_LAYERS*`DL_D_W-1:0] mre_d,
    output wire [2*N_LAYERS*`DL_X_W-1:0] mre_x,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job
);

  localparam N = N_LAYERS;
  localparam GZ_W = `DL_GZ_W;
  localparam Z_W = `DL_Z_W;
  localparam D_W = `DL_D_W;
  localparam X_W = `DL_X_W;
  localparam HS_W = `DL_HS_W;
  localparam A16_W = `DL_A_W;
  localparam C_W = `DL_C_W;
  localparam CT_W = `DL_MF_CT_W;
  localparam IQ_W = `DL_MF_IQ_W;
  localparam QM_W = `DL_QM_W;
  localparam C_SHIFT_W = `DL_CHAN_C_EXP_W;
  localparam C_EXP_W = `DL_CHAN_C_EXP_W;
  localparam X_SHIFT_W = `DL_CHAN_XSHIFT_W;
  localparam COLS = `DL_DATA_W / (2 * IQ_W);
  localparam NB = `DL_CHAN_BANKS;
  localparam BANK_W = `DL_CHAN_BANK_W;
  localparam H_ROW_W = COLS * 2 * HS_W;
  localparam OP_A_W = GZ_W;
  localparam OP_B_W = IQ_W;
  localparam SUM_W = `DL_MF_SUM_W;
  localparam CTX = 8;
  localparam CTX_W = $clog2(CTX);
  localparam Z_CTX_W = 2 * N * Z_W;

  // Array operations and their tag: kind, first beat, last beat, context, bank
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] OP_BEAT = 0, OP_X = 1, OP_T = 2;
  localparam TAG_BANK = 0;
  localparam TAG_CTX = TAG_BANK + BANK_W;
  localparam TAG_LAST = TAG_CTX + CTX_W;
  localparam TAG_FIRST = TAG_LAST + 1;
  localparam TAG_KIND = TAG_FIRST + 1;
  localparam TAG_W = TAG_KIND + KIND_W;

  // Context states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] CS_BEATS = 0, CS_CT = 1, CS_XWAIT = 2, CS_TP = 3, CS_TWAIT = 4, CS_GD = 5,
      CS_GWAIT = 6, CS_DONE = 7;

  integer k;
  genvar gl;

  // Bank state
  reg [NB-1:0] bank_full_reg;
  reg [BANK_W-1:0] read_bank_reg;
  reg [`DL_JOB_W-1:0] bank_job_reg[0:NB-1];
  reg [`DL_SLOT_W-1:0] bank_slot_reg[0:NB-1];
  reg [`DL_LAYERS_W-1:0] bank_layers_reg[0:NB-1];
  reg [`DL_QM_VEC_W-1:0] bank_qm_reg[0:NB-1];
  reg [`DL_LAYER_MASK_W-1:0] bank_tp_reg[0:NB-1];
  reg bank_mode_reg[0:NB-1];
  reg [`DL_CAP_W-1:0] bank_cap_reg[0:NB-1];
  reg [`DL_BLOCK_TILES_W-1:0] bank_ntiles_reg[0:NB-1];
  reg [N*C_SHIFT_W-1:0] bank_c_shift_reg[0:NB-1];
  reg [N*C_EXP_W-1:0] bank_c_exp_reg[0:NB-1];
  reg [N*X_SHIFT_W-1:0] bank_x_shift_reg[0:NB-1];
  reg [NB-1:0] bank_killed_reg;

  assign mfb_free = ~bank_full_reg;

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

  // Row shifts and exponents, registered on entry
  // Only array results of a committed bank read them, many cycles after the
  // commit, so they are written a cycle late to keep the row decode off the
  // ports.
  reg g_shift_valid_reg;
  reg [BANK_W-1:0] g_shift_bank_reg;
  reg [$clog2(N)-1:0] g_shift_row_reg;
  reg [C_SHIFT_W-1:0] g_c_shift_reg;
  reg [C_EXP_W-1:0] g_c_exp_reg;
  reg a_shift_valid_reg;
  reg [BANK_W-1:0] a_shift_bank_reg;
  reg [$clog2(N)-1:0] a_shift_row_reg;
  reg [X_SHIFT_W-1:0] a_x_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      g_shift_valid_reg <= 1'b0;
      a_shift_valid_reg <= 1'b0;
    end else begin
      g_shift_valid_reg <= mfg_wr_valid;
      a_shift_valid_reg <= mfa_wr_valid;
    end
    g_shift_bank_reg <= mfg_wr_bank;
    g_shift_row_reg <= mfg_wr_row;
    g_c_shift_reg <= mfg_wr_data[N*2*GZ_W+C_EXP_W+:C_SHIFT_W];
    g_c_exp_reg <= mfg_wr_data[N*2*GZ_W+:C_EXP_W];
    a_shift_bank_reg <= mfa_wr_bank;
    a_shift_row_reg <= mfa_wr_row;
    a_x_shift_reg <= mfa_wr_data[N*2*A16_W+:X_SHIFT_W];
  end

  always @(posedge clk) begin
    if (g_shift_valid_reg) begin
      bank_c_shift_reg[g_shift_bank_reg][g_shift_row_reg*C_SHIFT_W+:C_SHIFT_W] <= g_c_shift_reg;
      bank_c_exp_reg[g_shift_bank_reg][g_shift_row_reg*C_EXP_W+:C_EXP_W] <= g_c_exp_reg;
    end
    if (a_shift_valid_reg) begin
      bank_x_shift_reg[a_shift_bank_reg][a_shift_row_reg*X_SHIFT_W+:X_SHIFT_W] <= a_x_shift_reg;
    end
    if (mfb_done_valid) begin
      bank_job_reg[mfb_done_bank] <= mfb_done_job;
      bank_slot_reg[mfb_done_bank] <= mfb_done_slot;
      bank_layers_reg[mfb_done_bank] <= mfb_done_layers;
      bank_qm_reg[mfb_done_bank] <= mfb_done_qm;
      bank_tp_reg[mfb_done_bank] <= mfb_done_tp;
      bank_mode_reg[mfb_done_bank] <= mfb_done_mode;
      bank_cap_reg[mfb_done_bank] <= mfb_done_cap;
      bank_ntiles_reg[mfb_done_bank] <= mfb_done_ntiles;
    end
  end

  // RE contexts
  reg [CTX-1:0] ctx_valid_reg;
  reg [STATE_W-1:0] ctx_state_reg[0:CTX-1];
  reg [BANK_W-1:0] ctx_bank_reg[0:CTX-1];
  reg [`DL_JOB_W-1:0] ctx_job_reg[0:CTX-1];
  reg [`DL_TAG_W-1:0] ctx_tag_reg[0:CTX-1];
  reg [`DL_RE_W-1:0] ctx_re_reg[0:CTX-1];
  reg ctx_last_tile_reg[0:CTX-1];
  reg ctx_last_block_reg[0:CTX-1];
  reg ctx_killed_reg[0:CTX-1];
  reg [N*2*CT_W-1:0] ctx_ct_reg[0:CTX-1];
  reg [2*N*X_W-1:0] ctx_x_reg[0:CTX-1];
  reg [2*N*D_W-1:0] ctx_d_reg[0:CTX-1];

  reg [CTX_W-1:0] alloc_ptr_reg;
  reg [CTX_W-1:0] x_ptr_reg;
  reg [CTX_W-1:0] t_ptr_reg;
  reg [CTX_W-1:0] gd_ptr_reg;
  reg [CTX_W-1:0] retire_ptr_reg;
  reg [`DL_BLOCK_TILES_W-1:0] tiles_done_reg;
  reg in_re_reg;

  // Array arbitration: A product first, then G_T x_T, then IQ beats
  wire x_ready = ctx_valid_reg[x_ptr_reg] && (ctx_state_reg[x_ptr_reg] == CS_CT);
  wire t_ready = ctx_valid_reg[t_ptr_reg] && (ctx_state_reg[t_ptr_reg] == CS_TP);
  wire t_skip = ctx_valid_reg[t_ptr_reg] && (ctx_state_reg[t_ptr_reg] >= CS_GD);
  wire x_skip = !x_ready && ctx_valid_reg[x_ptr_reg] && (ctx_state_reg[x_ptr_reg] == CS_DONE);
  wire bank_ready = bank_full_reg[read_bank_reg];
  wire context_free = in_re_reg || !ctx_valid_reg[alloc_ptr_reg];
  // An RE whose job is killed between its beats is abandoned, and its context
  // retires as a dropped entry so the pointers behind it keep moving
  wire abandon = in_re_reg && (ctx_killed_reg[alloc_ptr_reg] ||
      (kill_valid_reg && (kill_job_reg == ctx_job_reg[alloc_ptr_reg])));
  wire bank_dead = bank_killed_reg[read_bank_reg] ||
      (kill_valid_reg && (kill_job_reg == bank_job_reg[read_bank_reg]));
  // The ready looks at no field of the beat, so it comes from flops. A beat
  // belongs to the read bank's job, so a kill of that job closes the ready
  // through bank_dead, and dl_tile withdraws the beats of a killed job in the
  // same cycle. The beat's own job is therefore not compared.
  wire beat_room = bank_ready && !bank_dead && context_free && !x_ready && !t_ready && !abandon;
  wire beat_go = iq_valid && beat_room;

  assign iq_ready = beat_room;

  wire x_go = x_ready;
  wire t_go = !x_ready && t_ready;
  wire [CTX_W-1:0] beat_ctx = alloc_ptr_reg;

  // Tile to block pairing
  wire tile_end = beat_go && iq_last && iq_tile_last_re;
  wire block_end = tile_end && (tiles_done_reg + 1'b1 == bank_ntiles_reg[read_bank_reg]);
  wire [CTX-1:0] ctx_in_read_bank;
  generate
    for (gl = 0; gl < CTX; gl = gl + 1) begin : g_bank_use
      assign ctx_in_read_bank[gl] = ctx_valid_reg[gl] && (ctx_bank_reg[gl] == read_bank_reg);
    end
  endgenerate
  wire bank_killed = bank_ready && bank_dead && !in_re_reg && (ctx_in_read_bank == {CTX{1'b0}});

  // H read address
  // The H RAMs read every cycle while dl_mf holds a block, from copies of the
  // read bank and of the beat index that load nothing else, so the address
  // comes from flops and the ready keeps its own drivers. The beat copy is
  // kept inverted (set before a first beat), because synthesis merges a plain
  // copy of in_re_reg back into it. The write side inverts the beat as well,
  // so both ports address the same words.
  reg h_rd_en_reg;
  reg [BANK_W-1:0] h_rd_bank_reg;
  reg h_rd_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_rd_en_reg <= 1'b0;
      h_rd_bank_reg <= {BANK_W{1'b0}};
      h_rd_first_reg <= 1'b1;
    end else begin
      h_rd_en_reg <= mfb_done_valid || (|bank_full_reg);
      if (block_end || bank_killed) begin
        h_rd_bank_reg <= h_rd_bank_reg + 1'b1;
      end
      if (beat_go) begin
        h_rd_first_reg <= iq_last;
      end
      if (abandon) begin
        h_rd_first_reg <= 1'b1;
      end
    end
  end

  // H writes, registered on entry
  // The write address goes to every H macro of the rows, too many loads for
  // the input budget. dl_chan writes H in its first stage, long before it
  // commits the bank, so a write that lands a cycle late is never read early.
  reg h_wr_valid_reg;
  reg [BANK_W-1:0] h_wr_bank_reg;
  reg [$clog2(N)-1:0] h_wr_row_reg;
  reg h_wr_first_reg;
  reg [`DL_DATA_W-1:0] h_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_wr_valid_reg <= 1'b0;
    end else begin
      h_wr_valid_reg <= mfh_wr_valid;
    end
    h_wr_bank_reg  <= mfh_wr_bank;
    h_wr_row_reg   <= mfh_wr_row;
    h_wr_first_reg <= !mfh_wr_beat;
    h_wr_data_reg  <= mfh_wr_data;
  end

  // Coefficient RAMs
  wire [  MF_ROWS*H_ROW_W-1:0] h_rd_data;
  wire [MF_ROWS*N*2*A16_W-1:0] a_rd_data;
  wire [ MF_ROWS*N*2*GZ_W-1:0] g_rd_data;

  dl_mf_coef #(
      .N_LAYERS(N_LAYERS),
      .MF_ROWS (MF_ROWS)
  ) u_coef (
      .clk(clk),
      .mfh_wr_valid(h_wr_valid_reg),
      .mfh_wr_bank(h_wr_bank_reg),
      .mfh_wr_row(h_wr_row_reg),
      .mfh_wr_beat(h_wr_first_reg),
      .mfh_wr_data(h_wr_data_reg),
      .mfa_wr_valid(mfa_wr_valid),
      .mfa_wr_bank(mfa_wr_bank),
      .mfa_wr_row(mfa_wr_row),
      .mfa_wr_a(mfa_wr_data[N*2*A16_W-1:0]),
      .mfg_wr_valid(mfg_wr_valid),
      .mfg_wr_bank(mfg_wr_bank),
      .mfg_wr_row(mfg_wr_row),
      .mfg_wr_g(mfg_wr_data[N*2*GZ_W-1:0]),
      .h_rd_en(h_rd_en_reg),
      .h_rd_bank(h_rd_bank_reg),
      .h_rd_beat(h_rd_first_reg),
      .h_rd_data(h_rd_data),
      .a_rd_en(x_go),
      .a_rd_bank(ctx_bank_reg[x_ptr_reg]),
      .a_rd_data(a_rd_data),
      .g_rd_en(t_go),
      .g_rd_bank(ctx_bank_reg[t_ptr_reg]),
      .g_rd_data(g_rd_data)
  );

  // Words of the result layers and their tags
  // The layer stage is the array result in the layers' input registers. c, x,
  // d0 and G_T x_T leave the layers in the word stage after it, and c~ in the
  // stage after that.
  wire [2*N*C_W-1:0] c_layer;
  wire [N*2*CT_W-1:0] ct_layer;
  wire [2*N*X_W-1:0] x_layer;
  wire [2*N*D_W-1:0] d_layer;
  wire [2*N*Z_W-1:0] gtx_layer;
  reg layer_valid_reg;
  reg [KIND_W-1:0] layer_kind_reg;
  reg layer_last_reg;
  reg [CTX_W-1:0] layer_ctx_reg;
  reg layer_needs_t_reg;
  wire layer_c = layer_valid_reg && (layer_kind_reg == OP_BEAT) && layer_last_reg;
  wire layer_x = layer_valid_reg && (layer_kind_reg == OP_X);
  reg word_valid_reg;
  reg [KIND_W-1:0] word_kind_reg;
  reg word_last_reg;
  reg [CTX_W-1:0] word_ctx_reg;
  reg word_needs_t_reg;
  wire word_c = word_valid_reg && (word_kind_reg == OP_BEAT) && word_last_reg;
  wire word_x = word_valid_reg && (word_kind_reg == OP_X);
  wire word_t = word_valid_reg && (word_kind_reg == OP_T);
  reg ct_valid_reg;
  reg [CTX_W-1:0] ct_ctx_reg;

  // Operand stage: RAM read now, array input next cycle
  reg op_valid_reg;
  reg [KIND_W-1:0] op_kind_reg;
  reg [CTX_W-1:0] op_ctx_reg;
  reg op_first_beat_reg;
  reg op_last_beat_reg;
  reg [COLS*OP_B_W-1:0] op_b_re_reg;
  reg [COLS*OP_B_W-1:0] op_b_im_reg;
  reg [BANK_W-1:0] op_bank_reg;
  reg op_ct_direct_reg;
  reg op_x_direct_reg;
  reg [N-1:0] op_tp_reg;

  // c~ as the A product operand
  // A c~ that is leaving the layers now has not reached the context yet, so
  // it is taken from the layers. One still a stage short goes from the layers
  // to the array directly in the next cycle.
  wire x_ct_in_layer = ct_valid_reg && (ct_ctx_reg == x_ptr_reg);
  wire x_ct_direct = word_c && (word_ctx_reg == x_ptr_reg);
  wire [N*2*CT_W-1:0] x_ct = x_ct_in_layer ? ct_layer : ctx_ct_reg[x_ptr_reg];

  // x of transform-precoded layers only, as the G_T x_T operand, taken the
  // same way
  wire [`DL_LAYER_MASK_W-1:0] t_tp = bank_tp_reg[ctx_bank_reg[t_ptr_reg]] & below_layers(
      bank_layers_reg[ctx_bank_reg[t_ptr_reg]]
  );
  wire t_x_in_layer = word_x && (word_ctx_reg == t_ptr_reg);
  wire t_x_direct = layer_x && (layer_ctx_reg == t_ptr_reg);
  wire [2*N*X_W-1:0] t_x = t_x_in_layer ? x_layer : ctx_x_reg[t_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= beat_go || x_go || t_go;
    end
    op_kind_reg <= x_go ? OP_X : t_go ? OP_T : OP_BEAT;
    op_ctx_reg <= x_go ? x_ptr_reg : t_go ? t_ptr_reg : beat_ctx;
    op_first_beat_reg <= iq_first;
    op_last_beat_reg <= iq_last;
    op_bank_reg <= x_go ? ctx_bank_reg[x_ptr_reg] : t_go ? ctx_bank_reg[t_ptr_reg] : read_bank_reg;
    op_ct_direct_reg <= x_go && x_ct_direct;
    op_x_direct_reg <= t_go && t_x_direct;
    op_tp_reg <= t_tp[N-1:0];
    for (k = 0; k < COLS; k = k + 1) begin
      if (x_go) begin
        op_b_re_reg[k*OP_B_W+:OP_B_W] <= (k < N) ? x_ct[k*2*CT_W+:CT_W] : {OP_B_W{1'b0}};
        op_b_im_reg[k*OP_B_W+:OP_B_W] <= (k < N) ? x_ct[k*2*CT_W+CT_W+:CT_W] : {OP_B_W{1'b0}};
      end else if (t_go) begin
        op_b_re_reg[k*OP_B_W+:OP_B_W] <= ((k < N) && t_tp[k]) ? t_x[k*X_W+:X_W] : {OP_B_W{1'b0}};
        op_b_im_reg[k*OP_B_W+:OP_B_W] <= ((k < N) && t_tp[k]) ? t_x[(N+k)*X_W+:X_W] : {OP_B_W{1'b0}};
      end else begin
        op_b_re_reg[k*OP_B_W+:OP_B_W] <= iq_data[2*IQ_W*k+:IQ_W];
        op_b_im_reg[k*OP_B_W+:OP_B_W] <= iq_data[2*IQ_W*k+IQ_W+:IQ_W];
      end
    end
  end

  // Column operands
  wire [COLS*OP_B_W-1:0] col_b_re;
  wire [COLS*OP_B_W-1:0] col_b_im;

  generate
    for (gl = 0; gl < COLS; gl = gl + 1) begin : g_column
      if (gl < N) begin : g_layer
        wire [OP_B_W-1:0] x_re = op_tp_reg[gl] ? x_layer[gl*X_W+:X_W] : {OP_B_W{1'b0}};
        wire [OP_B_W-1:0] x_im = op_tp_reg[gl] ? x_layer[(N+gl)*X_W+:X_W] : {OP_B_W{1'b0}};

        assign col_b_re[gl*OP_B_W+:OP_B_W] = op_ct_direct_reg ? ct_layer[gl*2*CT_W+:CT_W] :
            op_x_direct_reg ? x_re : op_b_re_reg[gl*OP_B_W+:OP_B_W];
        assign col_b_im[gl*OP_B_W+:OP_B_W] = op_ct_direct_reg ? ct_layer[gl*2*CT_W+CT_W+:CT_W] :
            op_x_direct_reg ? x_im : op_b_im_reg[gl*OP_B_W+:OP_B_W];
      end else begin : g_unused
        // The operand register holds zeros here for an A product or G_T x_T
        assign col_b_re[gl*OP_B_W+:OP_B_W] = op_b_re_reg[gl*OP_B_W+:OP_B_W];
        assign col_b_im[gl*OP_B_W+:OP_B_W] = op_b_im_reg[gl*OP_B_W+:OP_B_W];
      end
    end
  endgenerate

  // Array: conj(Hs) y, A16 c~ or G x_T, picked in each row
  wire array_valid;
  wire [TAG_W-1:0] array_tag;
  wire [MF_ROWS*SUM_W-1:0] array_re;
  wire [MF_ROWS*SUM_W-1:0] array_im;

  dl_mf_array #(
      .N_LAYERS(N_LAYERS),
      .ROWS(MF_ROWS),
      .COLS(COLS),
      .A_W(OP_A_W),
      .B_W(OP_B_W),
      .SUM_W(SUM_W),
      .TAG_W(TAG_W)
  ) u_array (
      .clk(clk),
      .rst_n(rst_n),
      .sel_ahead({t_go, x_go, !x_go && !t_go}),
      .in_valid(op_valid_reg),
      .in_tag({op_kind_reg, op_first_beat_reg, op_last_beat_reg, op_ctx_reg, op_bank_reg}),
      .in_h(h_rd_data),
      .in_a(a_rd_data),
      .in_g(g_rd_data),
      .in_b_re(col_b_re),
      .in_b_im(col_b_im),
      .out_valid(array_valid),
      .out_tag(array_tag),
      .out_re(array_re),
      .out_im(array_im)
  );

  wire [KIND_W-1:0] res_kind = array_tag[TAG_KIND+:KIND_W];
  wire res_first = array_tag[TAG_FIRST];
  wire res_last = array_tag[TAG_LAST];
  wire [CTX_W-1:0] res_ctx = array_tag[TAG_CTX+:CTX_W];
  wire [BANK_W-1:0] res_bank = array_tag[TAG_BANK+:BANK_W];

  // Results of the array per row
  wire [`DL_LAYER_MASK_W-1:0] res_tp = bank_tp_reg[res_bank];
  wire [`DL_LAYERS_W-1:0] res_layers = bank_layers_reg[res_bank];
  wire [QM_W*N-1:0] res_qm = bank_qm_reg[res_bank][QM_W*N-1:0];
  wire res_beat = array_valid && (res_kind == OP_BEAT);

  // Results per layer, registered in the layer
  wire [N*C_SHIFT_W-1:0] res_c_shift = bank_c_shift_reg[res_bank];
  wire [N*C_EXP_W-1:0] res_c_exp = bank_c_exp_reg[res_bank];
  wire [N*X_SHIFT_W-1:0] res_x_shift = bank_x_shift_reg[res_bank];

  generate
    for (gl = 0; gl < N; gl = gl + 1) begin : g_result
      wire used = gl < res_layers;

      dl_mf_result_layer #(
          .SUM_W(SUM_W)
      ) u_result (
          .clk(clk),
          .array_re(array_re[gl*SUM_W+:SUM_W]),
          .array_im(array_im[gl*SUM_W+:SUM_W]),
          .beat(res_beat),
          .accumulate(!res_first),
          .c_shift(res_c_shift[gl*C_SHIFT_W+:C_SHIFT_W]),
          .c_exp(res_c_exp[gl*C_EXP_W+:C_EXP_W]),
          .x_shift(res_x_shift[gl*X_SHIFT_W+:X_SHIFT_W]),
          .used(used),
          .searched(used && !res_tp[gl]),
          .qm(res_qm[QM_W*gl+:QM_W]),
          .c_re(c_layer[gl*C_W+:C_W]),
          .c_im(c_layer[(N+gl)*C_W+:C_W]),
          .ct_re(ct_layer[gl*2*CT_W+:CT_W]),
          .ct_im(ct_layer[gl*2*CT_W+CT_W+:CT_W]),
          .x_re(x_layer[gl*X_W+:X_W]),
          .x_im(x_layer[(N+gl)*X_W+:X_W]),
          .d_re(d_layer[gl*D_W+:D_W]),
          .d_im(d_layer[(N+gl)*D_W+:D_W]),
          .gtx_re(gtx_layer[gl*Z_W+:Z_W]),
          .gtx_im(gtx_layer[(N+gl)*Z_W+:Z_W])
      );
    end
  endgenerate

  wire [`DL_LAYER_MASK_W-1:0] res_tp_used = res_tp & below_layers(res_layers);
  wire needs_t = bank_mode_reg[res_bank] && (|res_tp_used);

  function automatic [`DL_LAYER_MASK_W-1:0] below_layers;
    input [`DL_LAYERS_W-1:0] limit;
    integer t;
    begin
      for (t = 0; t < `DL_LAYER_MASK_W; t = t + 1) begin
        below_layers[t] = t < limit;
      end
    end
  endfunction

  // Layer, word and c~ stages
  // The context state moves on with the array result itself, two cycles
  // before the layers' words reach the context and three before c~ does.
  // The A product, G_T x_T and G d0 that start in those cycles take their
  // operand from the layers instead.
  always @(posedge clk) begin
    if (!rst_n) begin
      layer_valid_reg <= 1'b0;
      word_valid_reg <= 1'b0;
      ct_valid_reg <= 1'b0;
    end else begin
      layer_valid_reg <= array_valid;
      word_valid_reg <= layer_valid_reg;
      ct_valid_reg <= word_c;
    end
    layer_kind_reg <= res_kind;
    layer_last_reg <= res_last;
    layer_ctx_reg <= res_ctx;
    layer_needs_t_reg <= needs_t;
    word_kind_reg <= layer_kind_reg;
    word_last_reg <= layer_last_reg;
    word_ctx_reg <= layer_ctx_reg;
    word_needs_t_reg <= layer_needs_t_reg;
    ct_ctx_reg <= word_ctx_reg;
  end

  // G d0 and z0
  // An RE without G_T x_T gets zeros written at its A product, because the
  // RAM has no reset and the word may hold an earlier RE's product.
  wire gd_go = ctx_valid_reg[gd_ptr_reg] && (ctx_state_reg[gd_ptr_reg] == CS_GD);
  wire gd_skip = ctx_valid_reg[gd_ptr_reg] && (ctx_state_reg[gd_ptr_reg] == CS_DONE);
  reg gd_valid_reg;
  reg [CTX_W-1:0] gd_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gd_valid_reg <= 1'b0;
    end else begin
      gd_valid_reg <= gd_go;
    end
    gd_ctx_reg <= gd_ptr_reg;
  end

  // The G rows of the context that G d0 points at in the next cycle are read
  // every cycle, so they are ready when G d0 starts, and the rows register
  // them a cycle ahead of d0. d0 of an A product that is leaving the layers
  // now is taken from there.
  wire [CTX_W-1:0] gd_ptr_next = (gd_go || gd_skip) ? gd_ptr_reg + 1'b1 : gd_ptr_reg;
  wire gd_d_in_layer = word_x && (word_ctx_reg == gd_ctx_reg);
  wire [2*N*D_W-1:0] gd_d = gd_d_in_layer ? d_layer : ctx_d_reg[gd_ctx_reg];

  wire gd_out_valid;
  wire [CTX_W-1:0] gd_out_ctx;
  wire [Z_CTX_W-1:0] z_rd_data;
  wire retire;

  dl_mf_z0 #(
      .N_LAYERS(N_LAYERS),
      .MF_ROWS(MF_ROWS),
      .CTX(CTX)
  ) u_z0 (
      .clk(clk),
      .rst_n(rst_n),
      .mfg_wr_valid(mfg_wr_valid),
      .mfg_wr_bank(mfg_wr_bank),
      .mfg_wr_row(mfg_wr_row),
      .mfg_wr_g(mfg_wr_data[N*2*GZ_W-1:0]),
      .c_wr_en(word_c),
      .gtx_wr_en(word_t || (word_x && !word_needs_t_reg)),
      .wr_ctx(word_ctx_reg),
      .c_wr_data(c_layer),
      .gtx_wr_data(word_t ? gtx_layer : {Z_CTX_W{1'b0}}),
      .g_rd_en(ctx_valid_reg[gd_ptr_next]),
      .g_rd_bank(ctx_bank_reg[gd_ptr_next]),
      .gd_valid(gd_valid_reg),
      .gd_ctx(gd_ctx_reg),
      .gd_d(gd_d),
      .z_done_valid(gd_out_valid),
      .z_done_ctx(gd_out_ctx),
      .z_rd_en(retire),
      .z_rd_ctx(retire_ptr_reg),
      .z_rd_data(z_rd_data)
  );

  // Context bookkeeping
  wire retire_ready = ctx_valid_reg[retire_ptr_reg] && (ctx_state_reg[retire_ptr_reg] == CS_DONE);
  reg out_valid_reg;
  reg [`DL_JOB_W-1:0] out_job_reg;
  // An RE of the killed job can reach the output register in the kill cycle
  // itself, so the output is masked in the cycle after
  wire out_killed = kill_valid_reg && (kill_job_reg == out_job_reg);
  wire out_live = out_valid_reg && !out_killed;
  wire out_take = !out_live || mre_ready;
  assign retire = retire_ready && out_take;
  wire retire_drop = ctx_killed_reg[retire_ptr_reg] ||
      (kill_valid_reg && (ctx_job_reg[retire_ptr_reg] == kill_job_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid_reg <= {CTX{1'b0}};
      alloc_ptr_reg <= {CTX_W{1'b0}};
      x_ptr_reg <= {CTX_W{1'b0}};
      t_ptr_reg <= {CTX_W{1'b0}};
      gd_ptr_reg <= {CTX_W{1'b0}};
      retire_ptr_reg <= {CTX_W{1'b0}};
      in_re_reg <= 1'b0;
    end else begin
      if (beat_go) begin
        in_re_reg <= !iq_last;
        if (iq_last) begin
          alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
        end
        if (iq_first) begin
          ctx_valid_reg[beat_ctx] <= 1'b1;
        end
      end
      if (x_go || x_skip) begin
        x_ptr_reg <= x_ptr_reg + 1'b1;
      end
      if (t_go || (!t_ready && t_skip)) begin
        t_ptr_reg <= t_ptr_reg + 1'b1;
      end
      if (gd_go || gd_skip) begin
        gd_ptr_reg <= gd_ptr_reg + 1'b1;
      end
      if (abandon) begin
        in_re_reg <= 1'b0;
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
      end
      if (retire) begin
        ctx_valid_reg[retire_ptr_reg] <= 1'b0;
        retire_ptr_reg <= retire_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_go && iq_first) begin
      ctx_state_reg[beat_ctx] <= CS_BEATS;
      ctx_bank_reg[beat_ctx] <= read_bank_reg;
      ctx_job_reg[beat_ctx] <= iq_job;
      ctx_tag_reg[beat_ctx] <= iq_tag;
      ctx_re_reg[beat_ctx] <= iq_re;
      ctx_killed_reg[beat_ctx] <= kill_valid_reg && (kill_job_reg == iq_job);
    end
    if (beat_go && iq_last) begin
      ctx_last_tile_reg[beat_ctx]  <= iq_tile_last_re;
      ctx_last_block_reg[beat_ctx] <= block_end;
    end
    if (array_valid && (res_kind == OP_X)) begin
      ctx_state_reg[res_ctx] <= needs_t ? CS_TP : CS_GD;
    end
    if (array_valid && (res_kind == OP_T)) begin
      ctx_state_reg[res_ctx] <= CS_GD;
    end
    if (word_x) begin
      ctx_x_reg[word_ctx_reg] <= x_layer;
      ctx_d_reg[word_ctx_reg] <= d_layer;
    end
    if (ct_valid_reg) begin
      ctx_ct_reg[ct_ctx_reg] <= ct_layer;
    end
    if (layer_c) begin
      ctx_state_reg[layer_ctx_reg] <= CS_CT;
    end
    if (x_go) begin
      ctx_state_reg[x_ptr_reg] <= CS_XWAIT;
    end
    if (t_go) begin
      ctx_state_reg[t_ptr_reg] <= CS_TWAIT;
    end
    if (gd_go) begin
      ctx_state_reg[gd_ptr_reg] <= CS_GWAIT;
    end
    if (gd_out_valid) begin
      ctx_state_reg[gd_out_ctx] <= CS_DONE;
    end
    if (abandon) begin
      ctx_state_reg[alloc_ptr_reg] <= CS_DONE;
      ctx_killed_reg[alloc_ptr_reg] <= 1'b1;
      ctx_last_block_reg[alloc_ptr_reg] <= 1'b0;
    end
    if (kill_valid_reg) begin
      for (k = 0; k < CTX; k = k + 1) begin
        if (ctx_valid_reg[k] && (ctx_job_reg[k] == kill_job_reg)) begin
          ctx_killed_reg[k] <= 1'b1;
        end
      end
    end
  end

  // Banks: commit from dl_chan, release after the block's last RE or on a kill
  wire release_last = retire && ctx_last_block_reg[retire_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_full_reg   <= {NB{1'b0}};
      read_bank_reg   <= {BANK_W{1'b0}};
      tiles_done_reg  <= {`DL_BLOCK_TILES_W{1'b0}};
      bank_killed_reg <= {NB{1'b0}};
    end else begin
      // Kill marks stay with the bank, so a job slot can be reused while a
      // killed block of its previous job still waits here
      for (k = 0; k < NB; k = k + 1) begin
        if (kill_valid_reg && bank_full_reg[k] && (bank_job_reg[k] == kill_job_reg)) begin
          bank_killed_reg[k] <= 1'b1;
        end
      end
      if (mfb_done_valid) begin
        bank_full_reg[mfb_done_bank]   <= 1'b1;
        bank_killed_reg[mfb_done_bank] <= mfb_done_killed;
      end
      if (tile_end) begin
        tiles_done_reg <= block_end ? {`DL_BLOCK_TILES_W{1'b0}} : tiles_done_reg + 1'b1;
      end
      if (block_end || bank_killed) begin
        read_bank_reg <= read_bank_reg + 1'b1;
      end
      if (bank_killed) begin
        bank_full_reg[read_bank_reg] <= 1'b0;
        tiles_done_reg <= {`DL_BLOCK_TILES_W{1'b0}};
      end
      if (release_last) begin
        bank_full_reg[ctx_bank_reg[retire_ptr_reg]] <= 1'b0;
      end
    end
  end

  // Output register
  reg [`DL_SLOT_W-1:0] out_slot_reg;
  reg [`DL_TAG_W-1:0] out_tag_reg;
  reg [`DL_RE_W-1:0] out_re_reg;
  reg out_mode_reg;
  reg [`DL_LAYER_MASK_W-1:0] out_tp_reg;
  reg [`DL_QM_VEC_W-1:0] out_qm_reg;
  reg [`DL_LAYERS_W-1:0] out_layers_reg;
  reg [`DL_CAP_W-1:0] out_cap_reg;
  reg out_last_block_reg;
  reg out_last_tile_reg;
  reg [2*N*D_W-1:0] out_d_reg;
  reg [2*N*X_W-1:0] out_x_reg;
  wire [BANK_W-1:0] retire_bank = ctx_bank_reg[retire_ptr_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_block_reg <= 1'b0;
      out_last_tile_reg <= 1'b0;
    end else if (out_take) begin
      out_valid_reg <= retire && !retire_drop;
      if (retire) begin
        out_last_block_reg <= ctx_last_block_reg[retire_ptr_reg];
        out_last_tile_reg  <= ctx_last_tile_reg[retire_ptr_reg];
      end
    end
    if (retire && out_take) begin
      out_job_reg <= ctx_job_reg[retire_ptr_reg];
      out_slot_reg <= bank_slot_reg[retire_bank];
      out_tag_reg <= ctx_tag_reg[retire_ptr_reg];
      out_re_reg <= ctx_re_reg[retire_ptr_reg];
      out_mode_reg <= bank_mode_reg[retire_bank];
      out_tp_reg <= bank_tp_reg[retire_bank];
      out_qm_reg <= bank_qm_reg[retire_bank];
      out_layers_reg <= bank_layers_reg[retire_bank];
      out_cap_reg <= bank_cap_reg[retire_bank];
      out_d_reg <= ctx_d_reg[retire_ptr_reg];
      out_x_reg <= ctx_x_reg[retire_ptr_reg];
    end
  end

  assign mre_valid = out_live;
  assign mre_job = out_job_reg;
  assign mre_slot = out_slot_reg;
  assign mre_tag = out_tag_reg;
  assign mre_re = out_re_reg;
  assign mre_mode = out_mode_reg;
  assign mre_tp = out_tp_reg;
  assign mre_qm = out_qm_reg;
  assign mre_layers = out_layers_reg;
  assign mre_cap = out_cap_reg;
  assign mre_last_of_block = out_last_block_reg;
  assign mre_last_of_tile = out_last_tile_reg;
  assign mre_z = z_rd_data;
  assign mre_d = out_d_reg;
  assign mre_x = out_x_reg;

endmodule
