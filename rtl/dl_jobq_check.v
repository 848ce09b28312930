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

    output wire                   done,
    output wire [ `DL_CELL_W-1:0] done_cell,
    output wire [            7:0] status,
    output wire [            7:0] code,
    output wire [ `DL_ADDR_W-1:0] err_addr,
    output wire [            4:0] tile_kib,
    output wire [`DL_BEATS_W-1:0] tile_beats,
    output wire [            5:0] h_beats,
    output wire [            1:0] block_kib,
    output wire [  `DL_PRB_W-1:0] nblocks,
    output wire [           14:0] tile_llr_bytes,
    output wire                   mode
);

  localparam XW = 44;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_FORMAT = 3'd1;
  localparam [2:0] ST_LIMITS = 3'd2;
  localparam [2:0] ST_EXTENT = 3'd3;
  localparam [2:0] ST_WINDOW = 3'd4;
  localparam [2:0] ST_LLR_END = 3'd5;
  localparam [2:0] ST_LLR_CMP = 3'd6;
  localparam [2:0] ST_DONE = 3'd7;

  localparam [7:0] CODE_CELL = 8'h01;
  localparam [7:0] CODE_RESERVED = 8'h02;
  localparam [7:0] CODE_PRB_START = 8'h03;
  localparam [7:0] CODE_PRB_COUNT = 8'h04;
  localparam [7:0] CODE_PRB_END = 8'h05;
  localparam [7:0] CODE_SYMBOLS = 8'h06;
  localparam [7:0] CODE_STREAMS = 8'h07;
  localparam [7:0] CODE_LAYERS = 8'h08;
  localparam [7:0] CODE_RANK = 8'h09;
  localparam [7:0] CODE_CHBLK = 8'h0A;
  localparam [7:0] CODE_CAP = 8'h0B;
  localparam [7:0] CODE_UNUSED_LAYER = 8'h0C;
  localparam [7:0] CODE_ALIGN = 8'h0D;
  localparam [7:0] CODE_STRIDE_ALIGN = 8'h0E;
  localparam [7:0] CODE_STRIDE_SIZE = 8'h0F;
  localparam [7:0] CODE_WIN_IQ = 8'h10;
  localparam [7:0] CODE_WIN_H = 8'h11;
  localparam [7:0] CODE_WIN_NOISE = 8'h12;
  localparam [7:0] CODE_WIN_LLR = 8'h13;
  localparam [7:0] CODE_WIN_SINR = 8'h14;

  localparam [5:0] MAX_STREAMS = N_STREAMS[5:0];
  localparam [4:0] MAX_LAYERS = N_LAYERS[4:0];

  integer l;

  reg [2:0] state_reg;
  reg [`DL_DATA_W-1:0] desc_reg;
  reg [`DL_CELL_W-1:0] cell_reg;
  reg [`DL_ADDR_W-1:0] base_reg;
  reg [`DL_ADDR_W-1:0] limit_reg;
  reg [`DL_CODE_W-1:0] code_reg;

  // Geometry
  reg [15:0] re_total_reg;
  reg [3:0] max_qm_reg;
  reg [4:0] tile_kib_reg;
  reg [`DL_BEATS_W-1:0] tile_beats_reg;
  reg [5:0] h_beats_reg;
  reg [1:0] block_kib_reg;
  reg [`DL_PRB_W-1:0] nblocks_reg;
  reg [14:0] tile_llr_bytes_reg;
  reg mode_reg;

  // Extents and window results
  reg [XW-1:0] iq_end_reg;
  reg [XW-1:0] h_end_reg;
  reg [XW-1:0] noise_end_reg;
  reg [XW-1:0] sinr_end_reg;
  reg [4:0] window_fail_reg;
  reg [XW-1:0] llr_start_reg;
  reg [XW-1:0] llr_end_reg;
  reg [`DL_ADDR_W-1:0] llr_fail_addr_reg;
  reg [4:0] layer_reg;

  // Descriptor fields
  wire [2:0] f_cell = desc_reg[`DL_DESC_CELL];
  wire f_mode = desc_reg[`DL_DESC_MODE];
  wire [8:0] f_prb_start = desc_reg[`DL_DESC_PRB_START];
  wire [`DL_PRB_W-1:0] f_prb_count = desc_reg[`DL_DESC_PRB_COUNT];
  wire [`DL_SYMBOLS_W-1:0] f_symbols = desc_reg[`DL_DESC_SYMBOLS];
  wire [`DL_STREAMS_W-1:0] f_streams = desc_reg[`DL_DESC_STREAMS];
  wire [`DL_LAYERS_W-1:0] f_layers = desc_reg[`DL_DESC_LAYERS];
  wire [`DL_CHBLK_W-1:0] f_chblk = desc_reg[`DL_DESC_CHBLK];
  wire [`DL_QM_VEC_W-1:0] f_qm = desc_reg[`DL_DESC_QM];
  wire [`DL_LAYER_MASK_W-1:0] f_tp = desc_reg[`DL_DESC_TP];
  wire [`DL_CAP_W-1:0] f_cap = desc_reg[`DL_DESC_CAP];
  wire [31:0] f_stride = desc_reg[`DL_DESC_LLR_STRIDE];
  wire [`DL_ADDR_W-1:0] f_iq = {desc_reg[`DL_DESC_IQ_HI], desc_reg[`DL_DESC_IQ_LO]};
  wire [`DL_ADDR_W-1:0] f_h = {desc_reg[`DL_DESC_H_HI], desc_reg[`DL_DESC_H_LO]};
  wire [`DL_ADDR_W-1:0] f_noise = {desc_reg[`DL_DESC_NOISE_HI], desc_reg[`DL_DESC_NOISE_LO]};
  wire [`DL_ADDR_W-1:0] f_llr = {desc_reg[`DL_DESC_LLR_HI], desc_reg[`DL_DESC_LLR_LO]};
  wire [`DL_ADDR_W-1:0] f_sinr = {desc_reg[`DL_DESC_SINR_HI], desc_reg[`DL_DESC_SINR_LO]};

  // Reserved bits of W0, W1, W2, W4 and W14
  wire reserved_set = (|desc_reg[7:3]) || (|desc_reg[15:9]) || (|desc_reg[47:41]) ||
      (|desc_reg[63:57]) || (|desc_reg[71:68]) || (|desc_reg[79:78]) ||
      (|desc_reg[87:85]) || (|desc_reg[95:90]) || (|desc_reg[159:149]) ||
      (|desc_reg[`DL_DESC_RSVD14]);

  // Per-layer use
  reg [15:0] layer_used;
  reg unused_layer_set;
  reg [7:0] sum_qm;
  reg [3:0] max_qm;
  always @(*) begin
    unused_layer_set = 1'b0;
    sum_qm = 8'd0;
    max_qm = 4'd0;
    for (l = 0; l < 16; l = l + 1) begin
      layer_used[l] = l < f_layers;
      if (!layer_used[l] && (f_qm[2*l+:2] != 2'd0 || f_tp[l])) begin
        unused_layer_set = 1'b1;
      end
      if (layer_used[l]) begin
        sum_qm = sum_qm + {5'd0, f_qm[2*l+:2], 1'b0} + 8'd2;
        if ({1'b0, f_qm[2*l+:2], 1'b0} + 4'd2 > max_qm) begin
          max_qm = {1'b0, f_qm[2*l+:2], 1'b0} + 4'd2;
        end
      end
    end
  end

  // Format checks, lowest code first
  wire [9:0] prb_end = {1'b0, f_prb_start} + {1'b0, f_prb_count};
  wire addr_misaligned = (|f_iq[5:0]) || (|f_h[5:0]) || (|f_noise[5:0]) || (|f_llr[5:0]) ||
      (|f_sinr[5:0]);
  wire multi_layer = f_layers >= 5'd2;
  reg [`DL_CODE_W-1:0] format_code;
  always @(*) begin
    format_code = 8'd0;
    if (multi_layer && (|f_stride[5:0])) format_code = CODE_STRIDE_ALIGN;
    if (addr_misaligned) format_code = CODE_ALIGN;
    if (unused_layer_set) format_code = CODE_UNUSED_LAYER;
    if (f_cap == 5'd0 || f_cap > 5'd16) format_code = CODE_CAP;
    if (f_chblk == 2'd3) format_code = CODE_CHBLK;
    if ({1'b0, f_layers} > f_streams) format_code = CODE_RANK;
    if (f_layers == 5'd0 || f_layers > MAX_LAYERS) format_code = CODE_LAYERS;
    if (f_streams == 6'd0 || f_streams > MAX_STREAMS) format_code = CODE_STREAMS;
    if (f_symbols == 4'd0 || f_symbols > 4'd14) format_code = CODE_SYMBOLS;
    if (prb_end > 10'd273) format_code = CODE_PRB_END;
    if (f_prb_count == 9'd0 || f_prb_count > 9'd273) format_code = CODE_PRB_COUNT;
    if (f_prb_start > 9'd272) format_code = CODE_PRB_START;
    if (reserved_set) format_code = CODE_RESERVED;
    if (f_cell != cell_reg) format_code = CODE_CELL;
  end

  // Geometry from the fields
  wire [1:0] beats_per_re = (f_streams > 6'd16) ? 2'd2 : 2'd1;
  wire [8:0] symbol_res = {5'd0, f_symbols} * 9'd12;
  wire [8:0] tile_beats_w = symbol_res << (beats_per_re - 2'd1);
  wire [8:0] tile_kib_w = (tile_beats_w + 9'd15) >> 4;
  wire [5:0] h_beats_w = {1'b0, f_layers} << (beats_per_re - 2'd1);
  wire [5:0] block_kib_w = (h_beats_w + 6'd15) >> 4;
  wire [3:0] chblk_minus_one = (4'd1 << f_chblk) - 4'd1;
  wire [9:0] nblocks_w = ({1'b0, f_prb_count} + {6'd0, chblk_minus_one}) >> f_chblk;
  wire [15:0] re_total_w = {7'd0, symbol_res} * {7'd0, f_prb_count};
  wire [16:0] tile_llr_w = {8'd0, symbol_res} * {9'd0, sum_qm};
  wire las_layer = |(~f_tp & layer_used);

  // Padded extents
  wire [XW-1:0] iq_extent = {{(XW - 24) {1'b0}}, {5'd0, f_prb_count} * {9'd0, tile_kib_reg}, 10'd0};
  wire [10:0] h_kib = {2'd0, nblocks_reg} * {9'd0, block_kib_reg};
  wire [XW-1:0] h_extent = {{(XW - 21) {1'b0}}, h_kib, 10'd0};
  wire [8:0] noise_lines = (nblocks_reg + 9'd15) >> 4;
  wire [XW-1:0] noise_extent = {{(XW - 15) {1'b0}}, noise_lines, 6'd0};
  wire [9:0] sinr_lines = ({1'b0, nblocks_reg} + 10'd1) >> 1;
  wire [XW-1:0] sinr_extent = {{(XW - 16) {1'b0}}, sinr_lines, 6'd0};
  wire [XW-1:0] one = {{(XW - 1) {1'b0}}, 1'b1};

  // LLR layer size
  wire [1:0] layer_qm_code = f_qm[2*layer_reg[3:0]+:2];
  wire [19:0] layer_bytes = {4'd0, re_total_reg} * {16'd0, layer_qm_code, 1'b0} +
      {3'd0, re_total_reg, 1'b0};
  wire [XW-1:0] layer_extent = {{(XW - 20) {1'b0}}, (layer_bytes + 20'd63) & ~20'd63};
  wire [19:0] largest_layer = {4'd0, re_total_reg} * {16'd0, max_qm_reg};

  wire [XW-1:0] base_x = {{(XW - `DL_ADDR_W) {1'b0}}, base_reg};
  wire [XW-1:0] limit_x = {{(XW - `DL_ADDR_W) {1'b0}}, limit_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      desc_reg <= {`DL_DATA_W{1'b0}};
      cell_reg <= {`DL_CELL_W{1'b0}};
      base_reg <= {`DL_ADDR_W{1'b0}};
      limit_reg <= {`DL_ADDR_W{1'b0}};
      code_reg <= 8'd0;
      re_total_reg <= 16'd0;
      max_qm_reg <= 4'd0;
      tile_kib_reg <= 5'd0;
      tile_beats_reg <= {`DL_BEATS_W{1'b0}};
      h_beats_reg <= 6'd0;
      block_kib_reg <= 2'd0;
      nblocks_reg <= 9'd0;
      tile_llr_bytes_reg <= 15'd0;
      mode_reg <= 1'b0;
      iq_end_reg <= {XW{1'b0}};
      h_end_reg <= {XW{1'b0}};
      noise_end_reg <= {XW{1'b0}};
      sinr_end_reg <= {XW{1'b0}};
      window_fail_reg <= 5'd0;
      llr_start_reg <= {XW{1'b0}};
      llr_end_reg <= {XW{1'b0}};
      llr_fail_addr_reg <= {`DL_ADDR_W{1'b0}};
      layer_reg <= 5'd0;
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
          tile_kib_reg <= tile_kib_w[4:0];
          h_beats_reg <= h_beats_w;
          block_kib_reg <= block_kib_w[1:0];
          nblocks_reg <= nblocks_w[8:0];
          tile_llr_bytes_reg <= tile_llr_w[14:0];
          mode_reg <= f_mode && las_layer;
        end

        ST_LIMITS: begin
          if (code_reg == 8'd0 && multi_layer && {12'd0, f_stride} < {24'd0, largest_layer}) begin
            code_reg  <= CODE_STRIDE_SIZE;
            state_reg <= ST_DONE;
          end else if (code_reg != 8'd0) begin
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
          layer_reg <= 5'd0;
        end

        ST_WINDOW: begin
          state_reg <= ST_LLR_END;
          window_fail_reg[0] <= f_iq < base_reg || iq_end_reg > limit_x;
          window_fail_reg[1] <= f_h < base_reg || h_end_reg > limit_x;
          window_fail_reg[2] <= f_noise < base_reg || noise_end_reg > limit_x;
          window_fail_reg[3] <= 1'b0;
          window_fail_reg[4] <= f_sinr < base_reg || sinr_end_reg > limit_x;
        end

        ST_LLR_END: begin
          state_reg   <= ST_LLR_CMP;
          llr_end_reg <= llr_start_reg + layer_extent - one;
        end

        ST_LLR_CMP: begin
          if (llr_start_reg < base_x || llr_end_reg > limit_x) begin
            window_fail_reg[3] <= 1'b1;
            llr_fail_addr_reg <= llr_start_reg[`DL_ADDR_W-1:0];
            state_reg <= ST_DONE;
          end else if (layer_reg + 5'd1 >= f_layers) begin
            state_reg <= ST_DONE;
          end else begin
            state_reg <= ST_LLR_END;
            layer_reg <= layer_reg + 5'd1;
            llr_start_reg <= llr_start_reg + {{(XW - 32) {1'b0}}, f_stride};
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
    if (code_reg == 8'd0) begin
      if (window_fail_reg[4]) begin
        final_code = CODE_WIN_SINR;
        final_addr = f_sinr;
      end
      if (window_fail_reg[3]) begin
        final_code = CODE_WIN_LLR;
        final_addr = llr_fail_addr_reg;
      end
      if (window_fail_reg[2]) begin
        final_code = CODE_WIN_NOISE;
        final_addr = f_noise;
      end
      if (window_fail_reg[1]) begin
        final_code = CODE_WIN_H;
        final_addr = f_h;
      end
      if (window_fail_reg[0]) begin
        final_code = CODE_WIN_IQ;
        final_addr = f_iq;
      end
    end
  end

  assign ready = state_reg == ST_IDLE;
  assign done = state_reg == ST_DONE;
  assign done_cell = cell_reg;
  assign code = final_code;
  assign status = (final_code == 8'd0) ? `DL_ST_OK :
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
  wire unused_bits = ^{desc_reg[511:480], desc_reg[223:160], desc_reg[31:16], tile_kib_w[8:5],
      block_kib_w[5:2], nblocks_w[9], tile_llr_w[16:15]};

endmodule
