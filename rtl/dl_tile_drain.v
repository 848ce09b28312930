`include "dl_defs.vh"

// Turn drain of dl_tile
//
// The oldest turn is written once all of its LLRs and SINR records are in.
// We walk its rows symbol by symbol and layer by layer, issue one write
// command per row (the row spans every tile of the turn) and feed the row's
// staged REs to the packer in groups of eight, then write the turn's SINR
// records as one more command. The staging of a symbol is released as soon as
// its last layer has been read, and the rest of the turn's staging and the
// turn report after the last write status has come back. A tile counts as
// done only when every row was issued and every beat that carries its bytes
// was written and answered OKAY.
module dl_tile_drain (
    input wire clk,
    input wire rst_n,

    // Oldest turn
    input wire tail_valid,
    input wire tail_complete,
    input wire tail_killed,
    input wire [`DL_TURN_INDEX_W-1:0] tail_index,
    input wire [`DL_JOB_W-1:0] tail_job,
    input wire [`DL_CELL_W-1:0] tail_cell,
    input wire [`DL_TURN_TILES_W-1:0] tail_ntiles,
    input wire [`DL_PRB_W-1:0] tail_prb0,
    input wire [`DL_PRB_W-1:0] tail_block0,
    input wire [`DL_TURN_TILES_W-1:0] tail_nblocks,
    input wire [`DL_LAYERS_W-1:0] tail_layers,
    input wire [`DL_QM_VEC_W-1:0] tail_qm,
    input wire [`DL_SYMBOLS_W-1:0] tail_symbols,
    input wire [`DL_PRB_W-1:0] tail_prb_count,
    input wire [`DL_ADDR_W-1:0] tail_llr_addr,
    input wire [`DL_STRIDE_W-1:0] tail_llr_stride,
    input wire [`DL_ADDR_W-1:0] tail_sinr_addr,
    input wire [`DL_ADDR_W-1:0] tail_win_base,
    input wire [`DL_ADDR_W-1:0] tail_win_limit,
    input wire [`DL_STAGE_GROUP_W-1:0] tail_base_group,
    input wire [`DL_ROW_GROUPS_W-1:0] tail_row_groups,
    output wire release_symbol,
    output wire release_tail,

    // Staging reads
    output wire stage_rd_en,
    output wire [`DL_STAGE_GROUP_W-1:0] stage_rd_group,
    output wire sinr_rd_en,
    output wire [`DL_SINR_ADDR_W-1:0] sinr_rd_addr,

    // Packer requests
    output wire req_valid,
    output wire req_sinr,
    output wire [`DL_LAYER_INDEX_W-1:0] req_layer,
    output wire [`DL_QM_W-1:0] req_qm,
    output wire [`DL_PACK_COUNT_W-1:0] req_count,
    output wire req_first,
    output wire req_last,
    output wire [`DL_ROW_OFFSET_W-1:0] req_offset,
    input wire [`DL_PACK_ROOM_W-1:0] room,
    input wire pack_busy,

    // Write commands and status
    output wire wrc_valid,
    input wire wrc_ready,
    output wire [`DL_ADDR_W-1:0] wrc_addr,
    output wire [`DL_BEATS_W-1:0] wrc_beats,
    output wire [`DL_JOB_W-1:0] wrc_job,
    output wire [`DL_CELL_W-1:0] wrc_cell,
    output wire [`DL_ADDR_W-1:0] wrc_win_base,
    output wire [`DL_ADDR_W-1:0] wrc_win_limit,
    output wire [`DL_WR_TAG_W-1:0] wrc_tag,
    input wire wrs_valid,
    input wire wrs_src,
    input wire wrs_error,
    input wire [`DL_ADDR_W-1:0] wrs_err_addr,
    input wire wrs_err_window,
    input wire [`DL_BEATS_W-1:0] wrs_err_first,
    input wire [`DL_BEATS_W-1:0] wrs_err_end,
    input wire [`DL_WR_TAG_W-1:0] wrs_tag,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // Turn done
    output wire turn_done_valid,
    output wire [`DL_JOB_W-1:0] turn_done_job,
    output wire turn_done_error,
    output wire [`DL_ADDR_W-1:0] turn_done_err_addr,
    output wire turn_done_err_window,
    output wire [`DL_TURN_RES_W-1:0] turn_done_res
);

  localparam STAGE_GROUPS = `DL_STAGE_GROUPS;
  localparam GROUP_W = `DL_STAGE_GROUP_W;
  localparam TURN_TILES = `DL_TURN_TILES;
  localparam RES_PER_SYMBOL = 12;
  localparam LAYER_W = `DL_LAYER_INDEX_W;
  localparam QM_W = `DL_QM_W;
  localparam ROW_GROUPS_W = `DL_ROW_GROUPS_W;
  localparam BEAT_OFFSET_W = `DL_ROW_OFFSET_W;
  localparam [BEAT_OFFSET_W-1:0] BEAT_LAST_BYTE = 6'd63;
  // PRBs and tiles in REs (273 PRBs of 12 REs), a row's first RE in its layer
  // plane (14 symbols of 273 PRBs), a row's bytes (8 tiles of 12 REs of 8
  // bytes) and a byte offset within a row or a layer plane
  localparam PRB_RES_W = 12;
  localparam SYMBOL_RES_W = 16;
  localparam ROW_BYTES_W = 10;
  localparam QM_SHIFT = 3;
  localparam QM_BYTES_W = SYMBOL_RES_W + QM_SHIFT;
  localparam SPAN_W = ROW_BYTES_W + 1;
  localparam OUTSTANDING_W = 8;
  localparam SINR_SHIFT = 5;
  localparam RES_W = `DL_TURN_RES_COUNT_W;
  localparam SYMBOL_TILES_W = 8;
  localparam [PRB_RES_W-1:0] PRB_RES = RES_PER_SYMBOL;
  localparam [SYMBOL_RES_W-1:0] TILE_RES = RES_PER_SYMBOL;
  localparam [RES_W-1:0] GOOD_TILE_RES = RES_PER_SYMBOL;
  localparam NEED_W = 2;
  localparam [NEED_W-1:0] ONE_BEAT = 1;
  localparam [NEED_W-1:0] TWO_BEATS = 2;
  localparam [`DL_PACK_COUNT_W-1:0] GROUP_COUNT = `DL_STAGE_BANKS;
  localparam [`DL_PACK_COUNT_W-1:0] HALF_GROUP_COUNT = `DL_STAGE_BANKS / 2;

  // Write tag: an LLR row, its layer's qm code and its first byte in the beat
  localparam TAG_ROW = 8;
  localparam TAG_QM_LOW = 6;

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_SYMBOL = 4'd1;
  localparam [STATE_W-1:0] S_ROW = 4'd2;
  localparam [STATE_W-1:0] S_CMD = 4'd3;
  localparam [STATE_W-1:0] S_DATA = 4'd4;
  localparam [STATE_W-1:0] S_SINR_ROW = 4'd5;
  localparam [STATE_W-1:0] S_SINR_CMD = 4'd6;
  localparam [STATE_W-1:0] S_SINR_DATA = 4'd7;
  localparam [STATE_W-1:0] S_WAIT = 4'd8;
  localparam [STATE_W-1:0] S_DONE = 4'd9;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;

  reg [LAYER_W-1:0] layer_reg;
  reg [`DL_SYMBOLS_W-1:0] symbol_reg;
  reg [ROW_GROUPS_W-1:0] group_reg;
  reg [QM_W-1:0] qm_code_reg;
  reg [`DL_ADDR_W-1:0] layer_base_reg;
  reg [`DL_ADDR_W-1:0] row_addr_reg;
  reg [GROUP_W-1:0] row_group_reg;
  reg [SYMBOL_RES_W-1:0] symbol_res_reg;
  reg [ROW_BYTES_W-1:0] row_bytes_reg;
  reg [QM_W-1:0] next_qm_code_reg;
  reg [`DL_ADDR_W-1:0] next_row_addr_reg;
  reg [ROW_BYTES_W-1:0] next_row_bytes_reg;
  reg release_symbol_reg;
  reg stop_reg;
  reg rows_done_reg;
  reg error_reg;
  reg [`DL_ADDR_W-1:0] err_addr_reg;
  reg err_window_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;
  reg [TURN_TILES-1:0] bad_tiles_reg;
  reg kill_seen_reg;
  reg [`DL_NJOBS-1:0] failed_reg;

  reg wrc_valid_reg;
  reg [`DL_ADDR_W-1:0] wrc_addr_reg;
  reg [`DL_BEATS_W-1:0] wrc_beats_reg;
  reg [`DL_WR_TAG_W-1:0] wrc_tag_reg;

  reg done_valid_reg;
  reg [`DL_JOB_W-1:0] done_job_reg;
  reg done_error_reg;
  reg [`DL_ADDR_W-1:0] done_err_addr_reg;
  reg done_err_window_reg;
  reg [`DL_TURN_RES_W-1:0] done_res_reg;

  // Bytes of a count of REs in one layer, qm bytes per RE
  function [QM_BYTES_W-1:0] times_qm;
    input [SYMBOL_RES_W-1:0] value;
    input [QM_W-1:0] code;
    begin
      case (code)
        `DL_QM_QPSK: times_qm = {{(QM_SHIFT - 1) {1'b0}}, value, 1'b0};
        `DL_QM_16QAM: times_qm = {1'b0, value, {(QM_SHIFT - 1) {1'b0}}};
        `DL_QM_64QAM:
        times_qm = {1'b0, value, {(QM_SHIFT - 1) {1'b0}}} + {{(QM_SHIFT - 1) {1'b0}}, value, 1'b0};
        default: times_qm = {value, {QM_SHIFT{1'b0}}};
      endcase
    end
  endfunction

  // Turn shape
  wire [PRB_RES_W-1:0] prb0_res = {{(PRB_RES_W - `DL_PRB_W) {1'b0}}, tail_prb0} * PRB_RES;
  wire [PRB_RES_W-1:0] prb_count_res = {{(PRB_RES_W - `DL_PRB_W) {1'b0}}, tail_prb_count} * PRB_RES;
  wire [SYMBOL_RES_W-1:0] row_res = {{(SYMBOL_RES_W - `DL_TURN_TILES_W) {1'b0}}, tail_ntiles} * TILE_RES;
  wire [QM_W-1:0] layer_qm = tail_qm[{layer_reg, 1'b0}+:QM_W];
  wire [QM_BYTES_W-1:0] layer_row_bytes = times_qm(row_res, layer_qm);
  wire [LAYER_W-1:0] next_layer = layer_reg + 1'b1;
  wire [QM_W-1:0] next_layer_qm = tail_qm[{next_layer, 1'b0}+:QM_W];
  wire [QM_BYTES_W-1:0] next_layer_row_bytes = times_qm(row_res, next_layer_qm);
  wire [`DL_ADDR_W-1:0] next_layer_base = layer_base_reg +
      {{(`DL_ADDR_W - `DL_STRIDE_W) {1'b0}}, tail_llr_stride};

  // Row position
  wire last_group = (group_reg == tail_row_groups - 1'b1);
  wire last_symbol = (symbol_reg == tail_symbols - 1'b1);
  wire last_layer = ({1'b0, layer_reg} == tail_layers - 1'b1);
  wire last_record = (group_reg == tail_nblocks - 1'b1);
  wire [GROUP_W:0] group_sum = {1'b0, row_group_reg} +
      {{(GROUP_W + 1 - ROW_GROUPS_W) {1'b0}}, group_reg};
  wire [GROUP_W-1:0] group_addr = (group_sum >= STAGE_GROUPS) ?
      group_sum[GROUP_W-1:0] - STAGE_GROUPS[GROUP_W-1:0] : group_sum[GROUP_W-1:0];
  wire [GROUP_W:0] next_row_sum = {1'b0, row_group_reg} +
      {{(GROUP_W + 1 - ROW_GROUPS_W) {1'b0}}, tail_row_groups};
  wire [GROUP_W-1:0] next_row_group = (next_row_sum >= STAGE_GROUPS) ?
      next_row_sum[GROUP_W-1:0] - STAGE_GROUPS[GROUP_W-1:0] : next_row_sum[GROUP_W-1:0];
  wire [SPAN_W-1:0] row_span = {{(SPAN_W - BEAT_OFFSET_W) {1'b0}}, row_addr_reg[BEAT_OFFSET_W-1:0]} +
      {1'b0, row_bytes_reg} + {{(SPAN_W - BEAT_OFFSET_W) {1'b0}}, BEAT_LAST_BYTE};
  wire unused_bits = &{
    1'b0,
    layer_row_bytes[QM_BYTES_W-1:ROW_BYTES_W],
    next_layer_row_bytes[QM_BYTES_W-1:ROW_BYTES_W],
    row_span[BEAT_OFFSET_W-1:0]
  };

  wire [NEED_W-1:0] need = last_group ? TWO_BEATS : ONE_BEAT;
  wire room_ok = (room >= {{(`DL_PACK_ROOM_W - NEED_W) {1'b0}}, need});
  wire llr_issue = (state_reg == S_DATA) && room_ok;
  wire sinr_issue = (state_reg == S_SINR_DATA) && room_ok;
  wire wrc_free = !wrc_valid_reg;
  wire kill_tail = kill_valid && (kill_job == tail_job);
  wire halt = stop_reg || kill_tail;
  wire wrc_load = ((state_reg == S_CMD) || (state_reg == S_SINR_CMD)) && !halt && wrc_free;

  // A write error kills the job only once dl_jobq has seen the turn report
  // and its kill has come back here. The job's next turn must not start
  // writing in those few cycles, so we hold it until the kill lands. Another
  // job's turn can fail in the meantime, so every job number has its own mark.
  wire tail_failed = failed_reg[tail_job];
  wire mark_failed = (state_reg == S_DONE) && error_reg && !kill_seen_reg && !kill_tail;

  wire wrs_ours = wrs_valid && (wrs_src == `DL_WR_TILE);

  // Tiles touched by the lost beats of a row. The span runs from the first
  // lost beat to the end of the last lost burst, counted in beats from the
  // row's first beat, and tile t holds row bytes t*12*qm up to (t+1)*12*qm
  // from the row's first byte. A row can lose beats without an error, when
  // dl_dma drops its bursts after a kill. A row that lost nothing reports an
  // empty span at 0, which touches no tile.
  wire wrs_row = wrs_ours && wrs_tag[TAG_ROW];
  wire [QM_W-1:0] err_qm = wrs_tag[TAG_QM_LOW+:QM_W];
  wire [BEAT_OFFSET_W-1:0] err_offset = wrs_tag[BEAT_OFFSET_W-1:0];
  wire [QM_BYTES_W-1:0] err_low = {{(QM_BYTES_W - `DL_BEATS_W - BEAT_OFFSET_W) {1'b0}}, wrs_err_first,
      {BEAT_OFFSET_W{1'b0}}};
  wire [QM_BYTES_W-1:0] err_high = {{(QM_BYTES_W - `DL_BEATS_W - BEAT_OFFSET_W) {1'b0}}, wrs_err_end,
      {BEAT_OFFSET_W{1'b0}}};
  wire [TURN_TILES-1:0] err_tiles;

  genvar t;
  generate
    for (t = 0; t < TURN_TILES; t = t + 1) begin : g_err_tile
      localparam [SYMBOL_RES_W-1:0] START_RES = t * RES_PER_SYMBOL;
      localparam [SYMBOL_RES_W-1:0] END_RES = (t + 1) * RES_PER_SYMBOL;
      wire [QM_BYTES_W-1:0] tile_start = {{(QM_BYTES_W - BEAT_OFFSET_W) {1'b0}}, err_offset} +
          times_qm(START_RES, err_qm);
      wire [QM_BYTES_W-1:0] tile_end = {{(QM_BYTES_W - BEAT_OFFSET_W) {1'b0}}, err_offset} +
          times_qm(END_RES, err_qm);
      assign err_tiles[t] = (tile_start < err_high) && (tile_end > err_low);
    end
  endgenerate

  // Tiles done
  reg [`DL_TURN_TILES_W-1:0] good_tiles;
  always @(*) begin : count_good
    integer i;
    good_tiles = {`DL_TURN_TILES_W{1'b0}};
    for (i = 0; i < TURN_TILES; i = i + 1) begin
      if ((i < tail_ntiles) && !bad_tiles_reg[i]) begin
        good_tiles = good_tiles + 1'b1;
      end
    end
  end

  wire [SYMBOL_TILES_W-1:0] good_symbol_tiles = good_tiles * tail_symbols;
  wire [RES_W-1:0] good_res = {{(RES_W - SYMBOL_TILES_W) {1'b0}}, good_symbol_tiles} * GOOD_TILE_RES;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (tail_valid && (tail_killed || (tail_complete && !tail_failed))) begin
          state_next = tail_killed ? S_WAIT : S_SYMBOL;
        end
      end
      S_SYMBOL: state_next = S_ROW;
      S_ROW: state_next = S_CMD;
      S_CMD: begin
        if (halt) begin
          state_next = S_WAIT;
        end else if (wrc_free) begin
          state_next = S_DATA;
        end
      end
      S_DATA: begin
        if (llr_issue && last_group) begin
          if (!last_layer) begin
            state_next = S_CMD;
          end else if (!last_symbol) begin
            state_next = S_SYMBOL;
          end else begin
            state_next = S_SINR_ROW;
          end
        end
      end
      S_SINR_ROW: state_next = S_SINR_CMD;
      S_SINR_CMD: begin
        if (halt) begin
          state_next = S_WAIT;
        end else if (wrc_free) begin
          state_next = S_SINR_DATA;
        end
      end
      S_SINR_DATA: begin
        if (sinr_issue && last_record) begin
          state_next = S_WAIT;
        end
      end
      S_WAIT: begin
        if (wrc_free && !pack_busy && (outstanding_reg == {OUTSTANDING_W{1'b0}})) begin
          state_next = S_DONE;
        end
      end
      S_DONE: state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin : control_update
    integer j;
    if (!rst_n) begin
      state_reg <= S_IDLE;
      wrc_valid_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      release_symbol_reg <= 1'b0;
      outstanding_reg <= {OUTSTANDING_W{1'b0}};
      stop_reg <= 1'b0;
      rows_done_reg <= 1'b0;
      error_reg <= 1'b0;
      bad_tiles_reg <= {TURN_TILES{1'b0}};
      kill_seen_reg <= 1'b0;
      failed_reg <= {`DL_NJOBS{1'b0}};
    end else begin
      state_reg <= state_next;
      done_valid_reg <= (state_reg == S_DONE);
      release_symbol_reg <= llr_issue && last_group && last_layer;

      if (wrc_load) begin
        wrc_valid_reg <= 1'b1;
      end else if (wrc_ready) begin
        wrc_valid_reg <= 1'b0;
      end

      if ((wrc_valid_reg && wrc_ready) && !wrs_ours) begin
        outstanding_reg <= outstanding_reg + 1'b1;
      end else if (!(wrc_valid_reg && wrc_ready) && wrs_ours) begin
        outstanding_reg <= outstanding_reg - 1'b1;
      end

      for (j = 0; j < `DL_NJOBS; j = j + 1) begin
        if (mark_failed && (tail_job == j[`DL_JOB_W-1:0])) begin
          failed_reg[j] <= 1'b1;
        end else if (kill_valid && (kill_job == j[`DL_JOB_W-1:0])) begin
          failed_reg[j] <= 1'b0;
        end
      end

      // A kill can land in the cycle a turn leaves idle, before the turn's
      // killed mark is set, so we keep it here too.
      if (state_reg == S_IDLE) begin
        stop_reg <= kill_tail;
        rows_done_reg <= 1'b0;
        error_reg <= 1'b0;
        bad_tiles_reg <= {TURN_TILES{1'b0}};
        kill_seen_reg <= kill_tail;
      end else begin
        if (kill_tail || (wrs_ours && wrs_error)) begin
          stop_reg <= 1'b1;
        end

        if (kill_tail) begin
          kill_seen_reg <= 1'b1;
        end

        if (wrs_row) begin
          bad_tiles_reg <= bad_tiles_reg | err_tiles;
        end

        if (llr_issue && last_group && last_symbol && last_layer) begin
          rows_done_reg <= 1'b1;
        end

        if (wrs_ours && wrs_error && !error_reg) begin
          error_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wrs_ours && wrs_error && !error_reg) begin
      err_addr_reg   <= wrs_err_addr;
      err_window_reg <= wrs_err_window;
    end

    case (state_reg)
      S_IDLE: begin
        symbol_reg <= {`DL_SYMBOLS_W{1'b0}};
      end
      S_SYMBOL: begin
        layer_reg <= {LAYER_W{1'b0}};
        layer_base_reg <= tail_llr_addr;
        if (symbol_reg == {`DL_SYMBOLS_W{1'b0}}) begin
          symbol_res_reg <= {{(SYMBOL_RES_W - PRB_RES_W) {1'b0}}, prb0_res};
          row_group_reg  <= tail_base_group;
        end else begin
          symbol_res_reg <= symbol_res_reg + {{(SYMBOL_RES_W - PRB_RES_W) {1'b0}}, prb_count_res};
          row_group_reg  <= next_row_group;
        end
      end
      // The next layer's row of the symbol is set up while this one is
      // issued, so it goes straight to its command
      S_CMD: begin
        next_qm_code_reg   <= next_layer_qm;
        next_row_bytes_reg <= next_layer_row_bytes[ROW_BYTES_W-1:0];
        next_row_addr_reg  <= next_layer_base +
            {{(`DL_ADDR_W - QM_BYTES_W) {1'b0}}, times_qm(symbol_res_reg, next_layer_qm)};
      end
      S_ROW: begin
        qm_code_reg   <= layer_qm;
        row_bytes_reg <= layer_row_bytes[ROW_BYTES_W-1:0];
        row_addr_reg  <= layer_base_reg +
            {{(`DL_ADDR_W - QM_BYTES_W) {1'b0}}, times_qm(symbol_res_reg, layer_qm)};
      end
      S_DATA: begin
        if (llr_issue) begin
          if (last_group) begin
            group_reg <= {ROW_GROUPS_W{1'b0}};
            if (last_layer) begin
              symbol_reg <= symbol_reg + 1'b1;
            end else begin
              layer_reg <= next_layer;
              layer_base_reg <= next_layer_base;
              qm_code_reg <= next_qm_code_reg;
              row_bytes_reg <= next_row_bytes_reg;
              row_addr_reg <= next_row_addr_reg;
            end
          end else begin
            group_reg <= group_reg + 1'b1;
          end
        end
      end
      S_SINR_ROW: begin
        row_addr_reg  <= tail_sinr_addr +
            {{(`DL_ADDR_W - `DL_PRB_W - SINR_SHIFT) {1'b0}}, tail_block0, {SINR_SHIFT{1'b0}}};
        row_bytes_reg <= {{(ROW_BYTES_W - `DL_TURN_TILES_W - SINR_SHIFT) {1'b0}}, tail_nblocks,
            {SINR_SHIFT{1'b0}}};
      end
      S_SINR_DATA: begin
        if (sinr_issue) begin
          group_reg <= group_reg + 1'b1;
        end
      end
      default: begin
      end
    endcase

    if (wrc_load) begin
      group_reg <= {ROW_GROUPS_W{1'b0}};
      wrc_addr_reg <= {row_addr_reg[`DL_ADDR_W-1:BEAT_OFFSET_W], {BEAT_OFFSET_W{1'b0}}};
      wrc_beats_reg <= {{(`DL_BEATS_W - SPAN_W + BEAT_OFFSET_W) {1'b0}},
          row_span[SPAN_W-1:BEAT_OFFSET_W]};
      wrc_tag_reg <= {(state_reg == S_CMD), qm_code_reg, row_addr_reg[BEAT_OFFSET_W-1:0]};
    end

    if (state_reg == S_DONE) begin
      done_job_reg <= tail_job;
      done_error_reg <= error_reg;
      done_err_addr_reg <= error_reg ? err_addr_reg : {`DL_ADDR_W{1'b0}};
      done_err_window_reg <= error_reg && err_window_reg;
      done_res_reg <= rows_done_reg ? {{(`DL_TURN_RES_W - RES_W) {1'b0}}, good_res} :
          {`DL_TURN_RES_W{1'b0}};
    end
  end

  assign stage_rd_en = llr_issue;
  assign stage_rd_group = group_addr;
  assign sinr_rd_en = sinr_issue;
  assign sinr_rd_addr = {tail_index, group_reg[`DL_SINR_ADDR_W-`DL_TURN_INDEX_W-1:0]};

  assign req_valid = llr_issue || sinr_issue;
  assign req_sinr = (state_reg == S_SINR_DATA);
  assign req_layer = layer_reg;
  assign req_qm = qm_code_reg;
  // A row of an odd number of tiles ends in a half group.
  assign req_count = (last_group && tail_ntiles[0]) ? HALF_GROUP_COUNT : GROUP_COUNT;
  assign req_first = (group_reg == {ROW_GROUPS_W{1'b0}});
  assign req_last = (state_reg == S_SINR_DATA) ? last_record : last_group;
  assign req_offset = row_addr_reg[BEAT_OFFSET_W-1:0];

  assign release_symbol = release_symbol_reg;
  assign release_tail = (state_reg == S_DONE);

  assign wrc_valid = wrc_valid_reg;
  assign wrc_addr = wrc_addr_reg;
  assign wrc_beats = wrc_beats_reg;
  assign wrc_job = tail_job;
  assign wrc_cell = tail_cell;
  assign wrc_win_base = tail_win_base;
  assign wrc_win_limit = tail_win_limit;
  assign wrc_tag = wrc_tag_reg;

  assign turn_done_valid = done_valid_reg;
  assign turn_done_job = done_job_reg;
  assign turn_done_error = done_error_reg;
  assign turn_done_err_addr = done_err_addr_reg;
  assign turn_done_err_window = done_err_window_reg;
  assign turn_done_res = done_res_reg;

endmodule
