// Descriptor validation
//
// One descriptor at a time is checked over a few cycles: the format checks
// first, then every padded extent against the cell window, one LLR layer per
// two cycles. The lowest failing code is reported. Alongside the verdict we
// return the job geometry that admission needs (strides, beats, block count).

`include "dl_defs.vh"

module dl_jobq_check #(
    parameter N_STREAMS = 32,
    parameter N_LAYERS  = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire                  start,
    output wire                  ready,
    input  wire [`DL_DATA_W-1:0] desc,
    input  wire [`DL_CELL_W-1:0] ring_cell,
    input  wire [`DL_ADDR_W-1:0] win_base,
    input  wire [`DL_ADDR_W-1:0] win_limit,

    output wire                            done,
    output wire [          `DL_CELL_W-1:0] done_cell,
    output wire [        `DL_STATUS_W-1:0] status,
    output wire [          `DL_CODE_W-1:0] code,
    output wire [          `DL_ADDR_W-1:0] err_addr,
    output wire [      `DL_TILE_KIB_W-1:0] tile_kib,
    output wire [         `DL_BEATS_W-1:0] tile_beats,
    output wire [       `DL_H_BEATS_W-1:0] h_beats,
    output wire [     `DL_BLOCK_KIB_W-1:0] block_kib,
    output wire [           `DL_PRB_W-1:0] nblocks,
    output wire [`DL_TILE_LLR_BYTES_W-1:0] tile_llr_bytes,
    output wire                            mode
);

  // Extents are summed with four guard bits above the address
  localparam XW = `DL_ADDR_W + 4;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 0;
  localparam [STATE_W-1:0] ST_FORMAT = 1;
  localparam [STATE_W-1:0] ST_LIMITS = 2;
  localparam [STATE_W-1:0] ST_EXTENT = 3;
  localparam [STATE_W-1:0] ST_WINDOW = 4;
  localparam [STATE_W-1:0] ST_LLR_END = 5;
  localparam [STATE_W-1:0] ST_LLR_CMP = 6;
  localparam [STATE_W-1:0] ST_DONE = 7;

  localparam [`DL_CODE_W-1:0] CODE_NONE = `DL_ERR_NONE;
  localparam [`DL_CODE_W-1:0] CODE_CELL = `DL_ERR_CELL_MISMATCH;
  localparam [`DL_CODE_W-1:0] CODE_RESERVED = `DL_ERR_RESERVED;
  localparam [`DL_CODE_W-1:0] CODE_PRB_START = `DL_ERR_PRB_START;
  localparam [`DL_CODE_W-1:0] CODE_PRB_COUNT = `DL_ERR_PRB_COUNT;
  localparam [`DL_CODE_W-1:0] CODE_PRB_END = `DL_ERR_PRB_RANGE;
  localparam [`DL_CODE_W-1:0] CODE_SYMBOLS = `DL_ERR_SYMBOLS;
  localparam [`DL_CODE_W-1:0] CODE_STREAMS = `DL_ERR_STREAMS;
  localparam [`DL_CODE_W-1:0] CODE_LAYERS = `DL_ERR_LAYERS;
  localparam [`DL_CODE_W-1:0] CODE_RANK = `DL_ERR_LAYERS_STREAMS;
  localparam [`DL_CODE_W-1:0] CODE_CHBLK = `DL_ERR_CHBLK;
  localparam [`DL_CODE_W-1:0] CODE_CAP = `DL_ERR_CAP;
  localparam [`DL_CODE_W-1:0] CODE_UNUSED_LAYER = `DL_ERR_UNUSED_LAYER;
  localparam [`DL_CODE_W-1:0] CODE_ALIGN = `DL_ERR_ADDR_ALIGN;
  localparam [`DL_CODE_W-1:0] CODE_STRIDE_ALIGN = `DL_ERR_STRIDE_ALIGN;
  localparam [`DL_CODE_W-1:0] CODE_STRIDE_SIZE = `DL_ERR_STRIDE_SMALL;
  localparam [`DL_CODE_W-1:0] CODE_WIN_IQ = `DL_ERR_WIN_IQ;
  localparam [`DL_CODE_W-1:0] CODE_WIN_H = `DL_ERR_WIN_H;
  localparam [`DL_CODE_W-1:0] CODE_WIN_NOISE = `DL_ERR_WIN_NOISE;
  localparam [`DL_CODE_W-1:0] CODE_WIN_LLR = `DL_ERR_WIN_LLR;
  localparam [`DL_CODE_W-1:0] CODE_WIN_SINR = `DL_ERR_WIN_SINR;

  // Field limits
  localparam [`DL_STREAMS_W-1:0] MAX_STREAMS = N_STREAMS;
  localparam [`DL_LAYERS_W-1:0] MAX_LAYERS = N_LAYERS;
  localparam [`DL_LAYERS_W-1:0] TWO_LAYERS = 2;
  localparam [`DL_PRB_W-1:0] MAX_PRBS = 273;
  localparam [`DL_PRB_W-1:0] MAX_PRB_START = MAX_PRBS - 1;
  localparam [`DL_SYMBOLS_W-1:0] MAX_SYMBOLS = 14;
  localparam [`DL_CAP_W-1:0] MAX_CAP = 16;
  localparam [`DL_CHBLK_W-1:0] CHBLK_RESERVED = 3;
  localparam [`DL_STREAMS_W-1:0] STREAMS_PER_BEAT = 16;

  // Descriptor words holding reserved bits
  localparam WORD_W = 32;
  localparam [WORD_W-1:0] W0_RSVD = `DL_DESC_W0_RSVD;
  localparam [WORD_W-1:0] W1_RSVD = `DL_DESC_W1_RSVD;
  localparam [WORD_W-1:0] W2_RSVD = `DL_DESC_W2_RSVD;
  localparam [WORD_W-1:0] W4_RSVD = `DL_DESC_W4_RSVD;
  localparam [WORD_W-1:0] W14_RSVD = `DL_DESC_W14_RSVD;

  // Geometry widths
  localparam QM_BITS_W = 4;
  localparam SUM_QM_W = 8;
  localparam TILE_RES_W = 9;
  localparam RE_TOTAL_W = 16;
  localparam TILE_LLR_W = 17;
  localparam PRB_END_W = `DL_PRB_W + 1;
  localparam SPAN_W = 4;
  localparam IQ_KIB_W = `DL_PRB_W + `DL_TILE_KIB_W;
  localparam H_KIB_W = `DL_PRB_W + `DL_BLOCK_KIB_W;
  localparam LAYER_BYTES_W = 20;

  // A KiB holds 16 beats, a noise line 16 block words and a SINR line two
  // block records
  localparam KIB_BEAT_SHIFT = `DL_KIB_SHIFT - `DL_BEAT_SHIFT;
  localparam NOISE_LINE_SHIFT = 4;
  localparam SINR_LINE_SHIFT = 1;

  localparam [QM_BITS_W-1:0] QM_BITS_MIN = 2;
  localparam [SUM_QM_W-1:0] SUM_BITS_MIN = 2;
  localparam [TILE_RES_W-1:0] RES_PER_SYMBOL = 12;
  localparam [`DL_BEATS_W-1:0] TILE_KIB_ROUND = (1 << KIB_BEAT_SHIFT) - 1;
  localparam [`DL_H_BEATS_W-1:0] BLOCK_KIB_ROUND = (1 << KIB_BEAT_SHIFT) - 1;
  localparam [SPAN_W-1:0] SPAN_ONE = 1;
  localparam [PRB_END_W-1:0] PRB_END_LIMIT = {1'b0, MAX_PRBS};
  localparam [`DL_PRB_W-1:0] NOISE_LINE_ROUND = (1 << NOISE_LINE_SHIFT) - 1;
  localparam [PRB_END_W-1:0] SINR_LINE_ROUND = (1 << SINR_LINE_SHIFT) - 1;
  localparam [LAYER_BYTES_W-1:0] BEAT_ROUND = (1 << `DL_BEAT_SHIFT) - 1;

  // Window check results, one bit per extent
  localparam WINDOWS = 5;
  localparam FAIL_IQ = 0;
  localparam FAIL_H = 1;
  localparam FAIL_NOISE = 2;
  localparam FAIL_LLR = 3;
  localparam FAIL_SINR = 4;

  integer l;

  reg [STATE_W-1:0] state_reg;
  reg [`DL_DATA_W-1:0] desc_reg;
  reg [`DL_CELL_W-1:0] cell_reg;
  reg [`DL_ADDR_W-1:0] base_reg;
  reg [`DL_ADDR_W-1:0] limit_reg;
  reg [`DL_CODE_W-1:0] code_reg;

  // Geometry
  reg [RE_TOTAL_W-1:0] re_total_reg;
  reg [QM_BITS_W-1:0] max_qm_reg;
  reg [`DL_TILE_KIB_W-1:0] tile_kib_reg;
  reg [`DL_BEATS_W-1:0] tile_beats_reg;
  reg [`DL_H_BEATS_W-1:0] h_beats_reg;
  reg [`DL_BLOCK_KIB_W-1:0] block_kib_reg;
  reg [`DL_PRB_W-1:0] nblocks_reg;
  reg [`DL_TILE_LLR_BYTES_W-1:0] tile_llr_bytes_reg;
  reg mode_reg;

  // Extents and window results
  reg [XW-1:0] iq_end_reg;
  reg [XW-1:0] h_end_reg;
  reg [XW-1:0] noise_end_reg;
  reg [XW-1:0] sinr_end_reg;
  reg [WINDOWS-1:0] window_fail_reg;
  reg [XW-1:0] llr_start_reg;
  reg [XW-1:0] llr_end_reg;
  reg [`DL_ADDR_W-1:0] llr_fail_addr_reg;
  reg [`DL_LAYERS_W-1:0] layer_reg;

  // Descriptor fields
  wire [`DL_CELL_W-1:0] f_cell = desc_reg[`DL_DESC_CELL];
  wire f_mode = desc_reg[`DL_DESC_MODE];
  wire [`DL_PRB_W-1:0] f_prb_start = desc_reg[`DL_DESC_PRB_START];
  wire [`DL_PRB_W-1:0] f_prb_count = desc_reg[`DL_DESC_PRB_COUNT];
  wire [`DL_SYMBOLS_W-1:0] f_symbols = desc_reg[`DL_DESC_SYMBOLS];
  wire [`DL_STREAMS_W-1:0] f_streams = desc_reg[`DL_DESC_STREAMS];
  wire [`DL_LAYERS_W-1:0] f_layers = desc_reg[`DL_DESC_LAYERS];
  wire [`DL_CHBLK_W-1:0] f_chblk = desc_reg[`DL_DESC_CHBLK];
  wire [`DL_QM_VEC_W-1:0] f_qm = desc_reg[`DL_DESC_QM];
  wire [`DL_LAYER_MASK_W-1:0] f_tp = desc_reg[`DL_DESC_TP];
  wire [`DL_CAP_W-1:0] f_cap = desc_reg[`DL_DESC_CAP];
  wire [`DL_STRIDE_W-1:0] f_stride = desc_reg[`DL_DESC_LLR_STRIDE];
  wire [`DL_ADDR_W-1:0] f_iq = {desc_reg[`DL_DESC_IQ_HI], desc_reg[`DL_DESC_IQ_LO]};
  wire [`DL_ADDR_W-1:0] f_h = {desc_reg[`DL_DESC_H_HI], desc_reg[`DL_DESC_H_LO]};
  wire [`DL_ADDR_W-1:0] f_noise = {desc_reg[`DL_DESC_NOISE_HI], desc_reg[`DL_DESC_NOISE_LO]};
  wire [`DL_ADDR_W-1:0] f_llr = {desc_reg[`DL_DESC_LLR_HI], desc_reg[`DL_DESC_LLR_LO]};
  wire [`DL_ADDR_W-1:0] f_sinr = {desc_reg[`DL_DESC_SINR_HI], desc_reg[`DL_DESC_SINR_LO]};

  // Reserved bits of W0, W1, W2, W4 and W14
  wire reserved_set = (|(desc_reg[0*WORD_W+:WORD_W] & W0_RSVD)) ||
      (|(desc_reg[1*WORD_W+:WORD_W] & W1_RSVD)) || (|(desc_reg[2*WORD_W+:WORD_W] & W2_RSVD)) ||
      (|(desc_reg[4*WORD_W+:WORD_W] & W4_RSVD)) || (|(desc_reg[14*WORD_W+:WORD_W] & W14_RSVD));

  // Per-layer use
  reg [`DL_LAYER_MASK_W-1:0] layer_used;
  reg unused_layer_set;
  reg [SUM_QM_W-1:0] sum_qm;
  reg [QM_BITS_W-1:0] max_qm;
  reg [`DL_QM_W-1:0] qm_code;
  always @(*) begin
    unused_layer_set = 1'b0;
    sum_qm = {SUM_QM_W{1'b0}};
    max_qm = {QM_BITS_W{1'b0}};
    for (l = 0; l < `DL_LAYER_MASK_W; l = l + 1) begin
      layer_used[l] = l < f_layers;
      qm_code = f_qm[`DL_QM_W*l+:`DL_QM_W];
      if (!layer_used[l] && (qm_code != {`DL_QM_W{1'b0}} || f_tp[l])) begin
        unused_layer_set = 1'b1;
      end
      if (layer_used[l]) begin
        sum_qm = sum_qm + {{(SUM_QM_W - `DL_QM_W - 1) {1'b0}}, qm_code, 1'b0} + SUM_BITS_MIN;
        if ({{(QM_BITS_W - `DL_QM_W - 1) {1'b0}}, qm_code, 1'b0} + QM_BITS_MIN > max_qm) begin
          max_qm = {{(QM_BITS_W - `DL_QM_W - 1) {1'b0}}, qm_code, 1'b0} + QM_BITS_MIN;
        end
      end
    end
  end

  // Format checks, lowest code first
  wire [PRB_END_W-1:0] prb_end = {1'b0, f_prb_start} + {1'b0, f_prb_count};
  wire addr_misaligned = (|f_iq[`DL_BEAT_SHIFT-1:0]) || (|f_h[`DL_BEAT_SHIFT-1:0]) ||
      (|f_noise[`DL_BEAT_SHIFT-1:0]) || (|f_llr[`DL_BEAT_SHIFT-1:0]) || (|f_sinr[`DL_BEAT_SHIFT-1:0]);
  wire multi_layer = f_layers >= TWO_LAYERS;
  reg [`DL_CODE_W-1:0] format_code;
  always @(*) begin
    format_code = CODE_NONE;
    if (multi_layer && (|f_stride[`DL_BEAT_SHIFT-1:0])) format_code = CODE_STRIDE_ALIGN;
    if (addr_misaligned) format_code = CODE_ALIGN;
    if (unused_layer_set) format_code = CODE_UNUSED_LAYER;
    if (f_cap == {`DL_CAP_W{1'b0}} || f_cap > MAX_CAP) format_code = CODE_CAP;
    if (f_chblk == CHBLK_RESERVED) format_code = CODE_CHBLK;
    if ({{(`DL_STREAMS_W - `DL_LAYERS_W) {1'b0}}, f_layers} > f_streams) format_code = CODE_RANK;
    if (f_layers == {`DL_LAYERS_W{1'b0}} || f_layers > MAX_LAYERS) format_code = CODE_LAYERS;
    if (f_streams == {`DL_STREAMS_W{1'b0}} || f_streams > MAX_STREAMS) format_code = CODE_STREAMS;
    if (f_symbols == {`DL_SYMBOLS_W{1'b0}} || f_symbols > MAX_SYMBOLS) format_code = CODE_SYMBOLS;
    if (prb_end > PRB_END_LIMIT) format_code = CODE_PRB_END;
    if (f_prb_count == {`DL_PRB_W{1'b0}} || f_prb_count > MAX_PRBS) format_code = CODE_PRB_COUNT;
    if (f_prb_start > MAX_PRB_START) format_code = CODE_PRB_START;
    if (reserved_set) format_code = CODE_RESERVED;
    if (f_cell != cell_reg) format_code = CODE_CELL;
  end

  // Geometry from the fields, where an RE of more than 16 streams takes two beats
  wire wide_re = f_streams > STREAMS_PER_BEAT;
  wire [TILE_RES_W-1:0] symbol_res = {{(TILE_RES_W - `DL_SYMBOLS_W) {1'b0}}, f_symbols} * RES_PER_SYMBOL;
  wire [`DL_BEATS_W-1:0] tile_beats_w = symbol_res << wide_re;
  wire [`DL_BEATS_W-1:0] tile_kib_w = (tile_beats_w + TILE_KIB_ROUND) >> KIB_BEAT_SHIFT;
  wire [`DL_H_BEATS_W-1:0] h_beats_w = {{(`DL_H_BEATS_W - `DL_LAYERS_W) {1'b0}}, f_layers} << wide_re;
  wire [`DL_H_BEATS_W-1:0] block_kib_w = (h_beats_w + BLOCK_KIB_ROUND) >> KIB_BEAT_SHIFT;
  wire [SPAN_W-1:0] chblk_minus_one = (SPAN_ONE << f_chblk) - SPAN_ONE;
  wire [PRB_END_W-1:0] nblocks_w = ({1'b0, f_prb_count} +
      {{(PRB_END_W - SPAN_W) {1'b0}}, chblk_minus_one}) >> f_chblk;
  wire [RE_TOTAL_W-1:0] re_total_w = {{(RE_TOTAL_W - TILE_RES_W) {1'b0}}, symbol_res} *
      {{(RE_TOTAL_W - `DL_PRB_W) {1'b0}}, f_prb_count};
  wire [TILE_LLR_W-1:0] tile_llr_w = {{(TILE_LLR_W - TILE_RES_W) {1'b0}}, symbol_res} *
      {{(TILE_LLR_W - SUM_QM_W) {1'b0}}, sum_qm};
  wire las_layer = |(~f_tp & layer_used);

  // Padded extents
  wire [IQ_KIB_W-1:0] iq_kib = {{(IQ_KIB_W - `DL_PRB_W) {1'b0}}, f_prb_count} *
      {{(IQ_KIB_W - `DL_TILE_KIB_W) {1'b0}}, tile_kib_reg};
  wire [XW-1:0] iq_extent = {
    {(XW - IQ_KIB_W - `DL_KIB_SHIFT) {1'b0}}, iq_kib, {`DL_KIB_SHIFT{1'b0}}
  };
  wire [H_KIB_W-1:0] h_kib = {{(H_KIB_W - `DL_PRB_W) {1'b0}}, nblocks_reg} *
      {{(H_KIB_W - `DL_BLOCK_KIB_W) {1'b0}}, block_kib_reg};
  wire [XW-1:0] h_extent = {{(XW - H_KIB_W - `DL_KIB_SHIFT) {1'b0}}, h_kib, {`DL_KIB_SHIFT{1'b0}}};
  wire [`DL_PRB_W-1:0] noise_lines = (nblocks_reg + NOISE_LINE_ROUND) >> NOISE_LINE_SHIFT;
  wire [XW-1:0] noise_extent = {
    {(XW - `DL_PRB_W - `DL_BEAT_SHIFT) {1'b0}}, noise_lines, {`DL_BEAT_SHIFT{1'b0}}
  };
  wire [PRB_END_W-1:0] sinr_lines = ({1'b0, nblocks_reg} + SINR_LINE_ROUND) >> SINR_LINE_SHIFT;
  wire [XW-1:0] sinr_extent = {
    {(XW - PRB_END_W - `DL_BEAT_SHIFT) {1'b0}}, sinr_lines, {`DL_BEAT_SHIFT{1'b0}}
  };
  wire [XW-1:0] one = {{(XW - 1) {1'b0}}, 1'b1};

  // LLR layer size
  wire [`DL_QM_W-1:0] layer_qm_code = f_qm[`DL_QM_W*layer_reg[`DL_LAYER_INDEX_W-1:0]+:`DL_QM_W];
  wire [LAYER_BYTES_W-1:0] layer_bytes = {{(LAYER_BYTES_W - RE_TOTAL_W) {1'b0}}, re_total_reg} *
      {{(LAYER_BYTES_W - `DL_QM_W - 1) {1'b0}}, layer_qm_code, 1'b0} +
      {{(LAYER_BYTES_W - RE_TOTAL_W - 1) {1'b0}}, re_total_reg, 1'b0};
  wire [XW-1:0] layer_extent = {
    {(XW - LAYER_BYTES_W) {1'b0}}, (layer_bytes + BEAT_ROUND) & ~BEAT_ROUND
  };
  wire [LAYER_BYTES_W-1:0] largest_layer = {{(LAYER_BYTES_W - RE_TOTAL_W) {1'b0}}, re_total_reg} *
      {{(LAYER_BYTES_W - QM_BITS_W) {1'b0}}, max_qm_reg};

  wire [XW-1:0] base_x = {{(XW - `DL_ADDR_W) {1'b0}}, base_reg};
  wire [XW-1:0] limit_x = {{(XW - `DL_ADDR_W) {1'b0}}, limit_reg};
  wire [XW-1:0] stride_x = {{(XW - `DL_STRIDE_W) {1'b0}}, f_stride};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      desc_reg <= {`DL_DATA_W{1'b0}};
      cell_reg <= {`DL_CELL_W{1'b0}};
      base_reg <= {`DL_ADDR_W{1'b0}};
      limit_reg <= {`DL_ADDR_W{1'b0}};
      code_reg <= CODE_NONE;
      re_total_reg <= {RE_TOTAL_W{1'b0}};
      max_qm_reg <= {QM_BITS_W{1'b0}};
      tile_kib_reg <= {`DL_TILE_KIB_W{1'b0}};
      tile_beats_reg <= {`DL_BEATS_W{1'b0}};
      h_beats_reg <= {`DL_H_BEATS_W{1'b0}};
      block_kib_reg <= {`DL_BLOCK_KIB_W{1'b0}};
      nblocks_reg <= {`DL_PRB_W{1'b0}};
      tile_llr_bytes_reg <= {`DL_TILE_LLR_BYTES_W{1'b0}};
      mode_reg <= 1'b0;
      iq_end_reg <= {XW{1'b0}};
      h_end_reg <= {XW{1'b0}};
      noise_end_reg <= {XW{1'b0}};
      sinr_end_reg <= {XW{1'b0}};
      window_fail_reg <= {WINDOWS{1'b0}};
      llr_start_reg <= {XW{1'b0}};
      llr_end_reg <= {XW{1'b0}};
      llr_fail_addr_reg <= {`DL_ADDR_W{1'b0}};
      layer_reg <= {`DL_LAYERS_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_FORMAT;
            desc_reg  <= desc;
            cell_reg  <= ring_cell;
            base_reg  <= win_base;
            limit_reg <= win_limit;
          end
        end

        ST_FORMAT: begin
          state_reg <= ST_LIMITS;
          code_reg <= format_code;
          re_total_reg <= re_total_w;
          max_qm_reg <= max_qm;
          tile_beats_reg <= tile_beats_w;
          tile_kib_reg <= tile_kib_w[`DL_TILE_KIB_W-1:0];
          h_beats_reg <= h_beats_w;
          block_kib_reg <= block_kib_w[`DL_BLOCK_KIB_W-1:0];
          nblocks_reg <= nblocks_w[`DL_PRB_W-1:0];
          tile_llr_bytes_reg <= tile_llr_w[`DL_TILE_LLR_BYTES_W-1:0];
          mode_reg <= f_mode && las_layer;
        end

        ST_LIMITS: begin
          if (code_reg == CODE_NONE && multi_layer &&
              stride_x < {{(XW - LAYER_BYTES_W) {1'b0}}, largest_layer}) begin
            code_reg  <= CODE_STRIDE_SIZE;
            state_reg <= ST_DONE;
          end else if (code_reg != CODE_NONE) begin
            state_reg <= ST_DONE;
          end else begin
            state_reg <= ST_EXTENT;
          end
        end

        ST_EXTENT: begin
          state_reg <= ST_WINDOW;
          iq_end_reg <= {{(XW - `DL_ADDR_W) {1'b0}}, f_iq} + iq_extent - one;
          h_end_reg <= {{(XW - `DL_ADDR_W) {1'b0}}, f_h} + h_extent - one;
          noise_end_reg <= {{(XW - `DL_ADDR_W) {1'b0}}, f_noise} + noise_extent - one;
          sinr_end_reg <= {{(XW - `DL_ADDR_W) {1'b0}}, f_sinr} + sinr_extent - one;
          llr_start_reg <= {{(XW - `DL_ADDR_W) {1'b0}}, f_llr};
          layer_reg <= {`DL_LAYERS_W{1'b0}};
        end

        ST_WINDOW: begin
          state_reg <= ST_LLR_END;
          window_fail_reg[FAIL_IQ] <= f_iq < base_reg || iq_end_reg > limit_x;
          window_fail_reg[FAIL_H] <= f_h < base_reg || h_end_reg > limit_x;
          window_fail_reg[FAIL_NOISE] <= f_noise < base_reg || noise_end_reg > limit_x;
          window_fail_reg[FAIL_LLR] <= 1'b0;
          window_fail_reg[FAIL_SINR] <= f_sinr < base_reg || sinr_end_reg > limit_x;
        end

        ST_LLR_END: begin
          state_reg   <= ST_LLR_CMP;
          llr_end_reg <= llr_start_reg + layer_extent - one;
        end

        ST_LLR_CMP: begin
          if (llr_start_reg < base_x || llr_end_reg > limit_x) begin
            window_fail_reg[FAIL_LLR] <= 1'b1;
            llr_fail_addr_reg <= llr_start_reg[`DL_ADDR_W-1:0];
            state_reg <= ST_DONE;
          end else if (layer_reg + 1'b1 >= f_layers) begin
            state_reg <= ST_DONE;
          end else begin
            state_reg <= ST_LLR_END;
            layer_reg <= layer_reg + 1'b1;
            llr_start_reg <= llr_start_reg + stride_x;
          end
        end

        ST_DONE: begin
          state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Verdict
  reg [`DL_CODE_W-1:0] final_code;
  reg [`DL_ADDR_W-1:0] final_addr;
  always @(*) begin
    final_code = code_reg;
    final_addr = {`DL_ADDR_W{1'b0}};
    if (code_reg == CODE_NONE) begin
      if (window_fail_reg[FAIL_SINR]) begin
        final_code = CODE_WIN_SINR;
        final_addr = f_sinr;
      end
      if (window_fail_reg[FAIL_LLR]) begin
        final_code = CODE_WIN_LLR;
        final_addr = llr_fail_addr_reg;
      end
      if (window_fail_reg[FAIL_NOISE]) begin
        final_code = CODE_WIN_NOISE;
        final_addr = f_noise;
      end
      if (window_fail_reg[FAIL_H]) begin
        final_code = CODE_WIN_H;
        final_addr = f_h;
      end
      if (window_fail_reg[FAIL_IQ]) begin
        final_code = CODE_WIN_IQ;
        final_addr = f_iq;
      end
    end
  end

  assign ready = state_reg == ST_IDLE;
  assign done = state_reg == ST_DONE;
  assign done_cell = cell_reg;
  assign code = final_code;
  assign status = (final_code == CODE_NONE) ? `DL_ST_OK :
      (final_code >= CODE_WIN_IQ) ? `DL_ST_WINDOW_ERR : `DL_ST_DESC_ERR;
  assign err_addr = final_addr;
  assign tile_kib = tile_kib_reg;
  assign tile_beats = tile_beats_reg;
  assign h_beats = h_beats_reg;
  assign block_kib = block_kib_reg;
  assign nblocks = nblocks_reg;
  assign tile_llr_bytes = tile_llr_bytes_reg;
  assign mode = mode_reg;

  // Tag, slot, budget and deadline pass unchecked, and the rounded sums keep
  // their top bits clear for any descriptor that passes the format checks.
  wire unused_bits = ^{desc_reg[`DL_DESC_TAG], desc_reg[`DL_DESC_DEADLINE], desc_reg[`DL_DESC_BUDGET],
      desc_reg[`DL_DESC_SLOT], tile_kib_w[`DL_BEATS_W-1:`DL_TILE_KIB_W],
      block_kib_w[`DL_H_BEATS_W-1:`DL_BLOCK_KIB_W], nblocks_w[`DL_PRB_W],
      tile_llr_w[TILE_LLR_W-1:`DL_TILE_LLR_BYTES_W]};

endmodule
