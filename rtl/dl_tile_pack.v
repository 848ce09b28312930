`include "dl_defs.vh"

// Write data packer of dl_tile
//
// Each request reads one group of eight staged REs (or one SINR record) and
// keeps qm bytes of one layer from each RE. The packed bytes are appended to
// a 128-byte window that starts at the row's first memory beat, and every
// full 64-byte beat goes to the output queue with its strobes. The last
// request of a row flushes the partial beat, so a row ends with up to two
// beats in one cycle. The caller issues a request only when the queue has
// room for every beat that could come of it.
module dl_tile_pack #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire req_valid,
    input wire req_sinr,
    input wire [`DL_LAYER_INDEX_W-1:0] req_layer,
    input wire [`DL_QM_W-1:0] req_qm,
    input wire [`DL_PACK_COUNT_W-1:0] req_count,
    input wire req_first,
    input wire req_last,
    input wire [`DL_ROW_OFFSET_W-1:0] req_offset,
    output wire [`DL_PACK_ROOM_W-1:0] room,
    output wire busy,

    input wire [`DL_STAGE_BANKS*N_LAYERS*`DL_RE_LLR_W-1:0] stage_rd_data,
    input wire [`DL_SINR_REC_W-1:0] sinr_rd_data,

    output wire wrd_valid,
    input wire wrd_ready,
    output wire [`DL_DATA_W-1:0] wrd_data,
    output wire [`DL_STRB_W-1:0] wrd_strb
);

  localparam RE_LLR_W = `DL_RE_LLR_W;
  localparam LLR_W = N_LAYERS * RE_LLR_W;
  localparam LAYER_W = (N_LAYERS > 1) ? $clog2(N_LAYERS) : 1;
  localparam GROUP_RES = `DL_STAGE_BANKS;
  localparam OUT_N = 8;
  localparam OUT_W = $clog2(OUT_N);
  localparam DATA_W = `DL_DATA_W;
  localparam BYTE_W = 8;
  localparam BYTE_SHIFT = $clog2(BYTE_W);
  localparam BEAT_BYTES = `DL_STRB_W;
  localparam WINDOW_W = 2 * DATA_W;
  localparam WINDOW_BYTES = 2 * BEAT_BYTES;
  localparam BYTES_W = $clog2(BEAT_BYTES + 1);
  localparam FILL_W = `DL_ROW_OFFSET_W;
  localparam RESERVED_W = OUT_W + 1;
  localparam ROOM_W = `DL_PACK_ROOM_W;
  localparam SINR_REC_BYTES = `DL_SINR_REC_W / BYTE_W;
  localparam [BYTES_W-1:0] SINR_BYTES = SINR_REC_BYTES[BYTES_W-1:0];

  // Bytes per RE of one layer, by modulation
  localparam [BYTES_W-1:0] QPSK_BYTES = 2;
  localparam [BYTES_W-1:0] QAM16_BYTES = 4;
  localparam [BYTES_W-1:0] QAM64_BYTES = 6;
  localparam [BYTES_W-1:0] QAM256_BYTES = 8;
  localparam COUNT_PAD_W = BYTES_W - `DL_PACK_COUNT_W;

  // Output beats of one request
  localparam NEED_W = 2;
  localparam [NEED_W-1:0] ONE_BEAT = 1;
  localparam [NEED_W-1:0] TWO_BEATS = 2;

  // Request in flight to the RAMs, which see it a cycle later through their
  // registered address copies
  reg sel_valid_reg;
  reg sel_sinr_reg;
  reg [LAYER_W-1:0] sel_layer_reg;
  reg [`DL_QM_W-1:0] sel_qm_reg;
  reg [`DL_PACK_COUNT_W-1:0] sel_count_reg;
  reg sel_first_reg;
  reg sel_last_reg;
  reg [`DL_ROW_OFFSET_W-1:0] sel_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg <= 1'b0;
    end else begin
      sel_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      sel_sinr_reg <= req_sinr;
      sel_layer_reg <= req_layer[LAYER_W-1:0];
      sel_qm_reg <= req_qm;
      sel_count_reg <= req_count;
      sel_first_reg <= req_first;
      sel_last_reg <= req_last;
      sel_offset_reg <= req_offset;
    end
  end

  // Request whose words are at the RAM outputs
  reg pick_valid_reg;
  reg pick_sinr_reg;
  reg [LAYER_W-1:0] pick_layer_reg;
  reg [`DL_QM_W-1:0] pick_qm_reg;
  reg [`DL_PACK_COUNT_W-1:0] pick_count_reg;
  reg pick_first_reg;
  reg pick_last_reg;
  reg [`DL_ROW_OFFSET_W-1:0] pick_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else begin
      pick_valid_reg <= sel_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (sel_valid_reg) begin
      pick_sinr_reg <= sel_sinr_reg;
      pick_layer_reg <= sel_layer_reg;
      pick_qm_reg <= sel_qm_reg;
      pick_count_reg <= sel_count_reg;
      pick_first_reg <= sel_first_reg;
      pick_last_reg <= sel_last_reg;
      pick_offset_reg <= sel_offset_reg;
    end
  end

  wire unused_layer_bits = &{1'b0, req_layer};

  // Layer select
  wire [DATA_W-1:0] chunks;
  genvar g;
  genvar j;
  generate
    for (g = 0; g < GROUP_RES; g = g + 1) begin : g_chunk
      assign chunks[g*RE_LLR_W+:RE_LLR_W] = stage_rd_data[g*LLR_W+pick_layer_reg*RE_LLR_W+:RE_LLR_W];
    end
  endgenerate

  // Byte compaction, one fixed map per modulation
  wire [DATA_W-1:0] packed_qpsk;
  wire [DATA_W-1:0] packed_16qam;
  wire [DATA_W-1:0] packed_64qam;
  wire [DATA_W-1:0] packed_256qam;
  generate
    for (j = 0; j < BEAT_BYTES; j = j + 1) begin : g_map
      if (j < GROUP_RES * QPSK_BYTES) begin : g_qpsk
        assign packed_qpsk[j*BYTE_W+:BYTE_W] =
            chunks[(j/QPSK_BYTES)*RE_LLR_W+(j%QPSK_BYTES)*BYTE_W+:BYTE_W];
      end else begin : g_qpsk_zero
        assign packed_qpsk[j*BYTE_W+:BYTE_W] = {BYTE_W{1'b0}};
      end

      if (j < GROUP_RES * QAM16_BYTES) begin : g_16qam
        assign packed_16qam[j*BYTE_W+:BYTE_W] =
            chunks[(j/QAM16_BYTES)*RE_LLR_W+(j%QAM16_BYTES)*BYTE_W+:BYTE_W];
      end else begin : g_16qam_zero
        assign packed_16qam[j*BYTE_W+:BYTE_W] = {BYTE_W{1'b0}};
      end

      if (j < GROUP_RES * QAM64_BYTES) begin : g_64qam
        assign packed_64qam[j*BYTE_W+:BYTE_W] =
            chunks[(j/QAM64_BYTES)*RE_LLR_W+(j%QAM64_BYTES)*BYTE_W+:BYTE_W];
      end else begin : g_64qam_zero
        assign packed_64qam[j*BYTE_W+:BYTE_W] = {BYTE_W{1'b0}};
      end

      assign packed_256qam[j*BYTE_W+:BYTE_W] =
          chunks[(j/QAM256_BYTES)*RE_LLR_W+(j%QAM256_BYTES)*BYTE_W+:BYTE_W];
    end
  endgenerate

  reg [DATA_W-1:0] packed_llr;
  reg [BYTES_W-1:0] llr_bytes;
  always @(*) begin
    case (pick_qm_reg)
      `DL_QM_QPSK: begin
        packed_llr = packed_qpsk;
        llr_bytes  = {{COUNT_PAD_W{1'b0}}, pick_count_reg} * QPSK_BYTES;
      end
      `DL_QM_16QAM: begin
        packed_llr = packed_16qam;
        llr_bytes  = {{COUNT_PAD_W{1'b0}}, pick_count_reg} * QAM16_BYTES;
      end
      `DL_QM_64QAM: begin
        packed_llr = packed_64qam;
        llr_bytes  = {{COUNT_PAD_W{1'b0}}, pick_count_reg} * QAM64_BYTES;
      end
      default: begin
        packed_llr = packed_256qam;
        llr_bytes  = {{COUNT_PAD_W{1'b0}}, pick_count_reg} * QAM256_BYTES;
      end
    endcase
  end

  wire [BYTES_W-1:0] pick_bytes = pick_sinr_reg ? SINR_BYTES : llr_bytes;

  reg  [BEAT_BYTES-1:0] pick_mask;
  always @(*) begin : byte_mask
    integer i;
    for (i = 0; i < BEAT_BYTES; i = i + 1) begin
      pick_mask[i] = (i < pick_bytes);
    end
  end

  wire [DATA_W-1:0] pick_source = pick_sinr_reg ?
      {{(DATA_W - `DL_SINR_REC_W) {1'b0}}, sinr_rd_data} : packed_llr;
  reg  [DATA_W-1:0] pick_data;
  always @(*) begin : byte_select
    integer i;
    for (i = 0; i < BEAT_BYTES; i = i + 1) begin
      pick_data[i*BYTE_W+:BYTE_W] = pick_mask[i] ? pick_source[i*BYTE_W+:BYTE_W] : {BYTE_W{1'b0}};
    end
  end

  // Packed group
  reg mrg_valid_reg;
  reg [DATA_W-1:0] mrg_data_reg;
  reg [BEAT_BYTES-1:0] mrg_mask_reg;
  reg [BYTES_W-1:0] mrg_bytes_reg;
  reg mrg_first_reg;
  reg mrg_last_reg;
  reg [FILL_W-1:0] mrg_offset_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mrg_valid_reg <= 1'b0;
    end else begin
      mrg_valid_reg <= pick_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_valid_reg) begin
      mrg_data_reg   <= pick_data;
      mrg_mask_reg   <= pick_mask;
      mrg_bytes_reg  <= pick_bytes;
      mrg_first_reg  <= pick_first_reg;
      mrg_last_reg   <= pick_last_reg;
      mrg_offset_reg <= pick_offset_reg;
    end
  end

  // Merge into the beat window
  reg [WINDOW_W-1:0] window_reg;
  reg [WINDOW_BYTES-1:0] window_mask_reg;
  reg [FILL_W-1:0] fill_reg;

  wire [FILL_W-1:0] fill = mrg_first_reg ? mrg_offset_reg : fill_reg;
  wire [WINDOW_W-1:0] window_base = mrg_first_reg ? {WINDOW_W{1'b0}} : window_reg;
  wire [WINDOW_BYTES-1:0] window_mask_base = mrg_first_reg ? {WINDOW_BYTES{1'b0}} : window_mask_reg;
  wire [WINDOW_W-1:0] window_next = window_base | ({{DATA_W{1'b0}}, mrg_data_reg} << {fill, {BYTE_SHIFT{1'b0}}});
  wire [WINDOW_BYTES-1:0] window_mask_next = window_mask_base | ({{BEAT_BYTES{1'b0}}, mrg_mask_reg} << fill);
  wire [BYTES_W:0] fill_total = {{(BYTES_W + 1 - FILL_W) {1'b0}}, fill} + {1'b0, mrg_bytes_reg};
  wire beat_full = fill_total[FILL_W];
  wire push_low = mrg_valid_reg && (beat_full || (mrg_last_reg && (fill_total != {(BYTES_W + 1) {1'b0}})));
  wire push_high = mrg_valid_reg && mrg_last_reg && beat_full && (fill_total[FILL_W-1:0] != {FILL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {FILL_W{1'b0}};
    end else if (mrg_valid_reg) begin
      fill_reg <= fill_total[FILL_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (mrg_valid_reg) begin
      if (beat_full) begin
        window_reg <= {{DATA_W{1'b0}}, window_next[WINDOW_W-1:DATA_W]};
        window_mask_reg <= {{BEAT_BYTES{1'b0}}, window_mask_next[WINDOW_BYTES-1:BEAT_BYTES]};
      end else begin
        window_reg <= window_next;
        window_mask_reg <= window_mask_next;
      end
    end
  end

  // Output queue
  reg [`DL_DATA_W-1:0] out_data_reg[0:OUT_N-1];
  reg [`DL_STRB_W-1:0] out_strb_reg[0:OUT_N-1];
  reg [OUT_W-1:0] out_head_reg;
  reg [OUT_W-1:0] out_tail_reg;
  reg [OUT_W:0] out_count_reg;
  reg [RESERVED_W-1:0] reserved_reg;

  wire out_pop = wrd_ready && (out_count_reg != 0);
  wire [NEED_W-1:0] push_count = {{(NEED_W - 1) {1'b0}}, push_low} + {{(NEED_W - 1) {1'b0}}, push_high};
  wire [NEED_W-1:0] req_need = req_last ? TWO_BEATS : ONE_BEAT;
  wire [NEED_W-1:0] mrg_need = mrg_last_reg ? TWO_BEATS : ONE_BEAT;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_head_reg  <= {OUT_W{1'b0}};
      out_tail_reg  <= {OUT_W{1'b0}};
      out_count_reg <= {(OUT_W + 1) {1'b0}};
      reserved_reg  <= {RESERVED_W{1'b0}};
    end else begin
      out_tail_reg <= out_tail_reg + {{(OUT_W - NEED_W) {1'b0}}, push_count};
      out_count_reg <= out_count_reg + {{(OUT_W + 1 - NEED_W) {1'b0}}, push_count} - {{OUT_W{1'b0}}, out_pop};
      reserved_reg <= reserved_reg + (req_valid ? {{(RESERVED_W - NEED_W) {1'b0}}, req_need} : {RESERVED_W{1'b0}}) -
          (mrg_valid_reg ? {{(RESERVED_W - NEED_W) {1'b0}}, mrg_need} : {RESERVED_W{1'b0}});

      if (out_pop) begin
        out_head_reg <= out_head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_low) begin
      out_data_reg[out_tail_reg] <= window_next[DATA_W-1:0];
      out_strb_reg[out_tail_reg] <= window_mask_next[BEAT_BYTES-1:0];
    end

    if (push_high) begin
      out_data_reg[out_tail_reg+1'b1] <= window_next[WINDOW_W-1:DATA_W];
      out_strb_reg[out_tail_reg+1'b1] <= window_mask_next[WINDOW_BYTES-1:BEAT_BYTES];
    end
  end

  assign room = OUT_N[ROOM_W-1:0] - {{(ROOM_W - OUT_W - 1) {1'b0}}, out_count_reg} -
      {{(ROOM_W - RESERVED_W) {1'b0}}, reserved_reg};
  assign busy = sel_valid_reg || pick_valid_reg || mrg_valid_reg || (out_count_reg != 0);

  assign wrd_valid = (out_count_reg != 0);
  assign wrd_data = out_data_reg[out_head_reg];
  assign wrd_strb = out_strb_reg[out_head_reg];

endmodule
