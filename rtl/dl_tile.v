`include "dl_defs.vh"

// Tile buffers: IQ input slots, H store and LLR/SINR staging
//
// dl_jobq reserves staging for a whole turn before it admits the turn's
// tiles, and each admitted tile takes an IQ slot and is tagged with its turn
// and its place in the turn. IQ goes to dl_mf in admission order, LLRs and
// SINR records come back by tag, and a finished turn is written row by row.
module dl_tile #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    // Turn reservation
    input wire turn_valid,
    output wire turn_ready,
    input wire [`DL_JOB_W-1:0] turn_job,
    input wire [`DL_CELL_W-1:0] turn_cell,
    input wire [`DL_TURN_TILES_W-1:0] turn_ntiles,
    input wire [`DL_PRB_W-1:0] turn_prb0,
    input wire [`DL_PRB_W-1:0] turn_block0,
    input wire [`DL_TURN_TILES_W-1:0] turn_nblocks,
    input wire [`DL_LLR_BYTES_W-1:0] turn_llr_bytes,
    input wire [`DL_LAYERS_W-1:0] turn_layers,
    input wire [`DL_QM_VEC_W-1:0] turn_qm,
    input wire [`DL_SYMBOLS_W-1:0] turn_symbols,
    input wire [`DL_PRB_W-1:0] turn_prb_count,
    input wire [`DL_ADDR_W-1:0] turn_llr_addr,
    input wire [`DL_STRIDE_W-1:0] turn_llr_stride,
    input wire [`DL_ADDR_W-1:0] turn_sinr_addr,
    input wire [`DL_ADDR_W-1:0] turn_win_base,
    input wire [`DL_ADDR_W-1:0] turn_win_limit,

    // Tile admission
    input wire tile_valid,
    output wire tile_ready,
    input wire [`DL_JOB_W-1:0] tile_job,
    input wire [`DL_CELL_W-1:0] tile_cell,
    input wire [`DL_ADDR_W-1:0] tile_iq_addr,
    input wire [`DL_BEATS_W-1:0] tile_beats,
    input wire [`DL_STREAMS_W-1:0] tile_streams,
    input wire [`DL_SYMBOLS_W-1:0] tile_symbols,
    input wire tile_first_of_block,
    input wire tile_last_of_block,

    // Turn done
    output wire turn_done_valid,
    output wire [`DL_JOB_W-1:0] turn_done_job,
    output wire turn_done_error,
    output wire [`DL_ADDR_W-1:0] turn_done_err_addr,
    output wire turn_done_err_window,
    output wire [`DL_TURN_RES_W-1:0] turn_done_res,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // IQ read commands
    output wire irc_valid,
    input wire irc_ready,
    output wire [`DL_ADDR_W-1:0] irc_addr,
    output wire [`DL_BEATS_W-1:0] irc_beats,
    output wire [`DL_DEST_INDEX_W-1:0] irc_dest_index,
    output wire [`DL_JOB_W-1:0] irc_job,
    output wire [`DL_CELL_W-1:0] irc_cell,
    output wire [`DL_ADDR_W-1:0] irc_win_base,
    output wire [`DL_ADDR_W-1:0] irc_win_limit,

    // Read data
    input wire rdd_valid,
    input wire [`DL_DEST_W-1:0] rdd_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    input wire [`DL_BEATS_W-1:0] rdd_beat,
    input wire [`DL_DATA_W-1:0] rdd_data,
    input wire [`DL_JOB_W-1:0] rdd_job,

    // H store read port
    input wire chan_h_rd,
    input wire [`DL_HENTRY_W-1:0] chan_h_entry,
    input wire [`DL_H_BEAT_W-1:0] chan_h_beat,
    input wire [`DL_NCELLS-1:0] h_use_entry,
    output wire [`DL_DATA_W-1:0] chan_h_data,

    // IQ to dl_mf
    output wire iq_valid,
    input wire iq_ready,
    output wire [`DL_DATA_W-1:0] iq_data,
    output wire iq_first,
    output wire iq_last,
    output wire [`DL_RE_W-1:0] iq_re,
    output wire iq_tile_last_re,
    output wire [`DL_JOB_W-1:0] iq_job,
    output wire [`DL_TAG_W-1:0] iq_tag,

    // SINR records from dl_chan
    input wire sinr_valid,
    output wire sinr_ready,
    input wire [`DL_JOB_W-1:0] sinr_job,
    input wire [`DL_PRB_W-1:0] sinr_block,
    input wire [`DL_SINR_REC_W-1:0] sinr_data,

    // LLRs from dl_soft
    input wire llr_valid,
    output wire llr_ready,
    input wire [`DL_JOB_W-1:0] llr_job,
    input wire [`DL_TAG_W-1:0] llr_tag,
    input wire [`DL_RE_W-1:0] llr_re,
    input wire [N_LAYERS*`DL_RE_LLR_W-1:0] llr_data,

    // Writes
    output wire wrc_valid,
    input wire wrc_ready,
    output wire [`DL_ADDR_W-1:0] wrc_addr,
    output wire [`DL_BEATS_W-1:0] wrc_beats,
    output wire [`DL_JOB_W-1:0] wrc_job,
    output wire [`DL_CELL_W-1:0] wrc_cell,
    output wire [`DL_ADDR_W-1:0] wrc_win_base,
    output wire [`DL_ADDR_W-1:0] wrc_win_limit,
    output wire [`DL_WR_TAG_W-1:0] wrc_tag,
    output wire wrd_valid,
    input wire wrd_ready,
    output wire [`DL_DATA_W-1:0] wrd_data,
    output wire [`DL_STRB_W-1:0] wrd_strb,
    input wire wrs_valid,
    input wire wrs_src,
    input wire wrs_error,
    input wire [`DL_ADDR_W-1:0] wrs_err_addr,
    input wire wrs_err_window,
    input wire [`DL_BEATS_W-1:0] wrs_err_first,
    input wire [`DL_BEATS_W-1:0] wrs_err_end,
    input wire [`DL_WR_TAG_W-1:0] wrs_tag
);

  // Staging is reserved in whole REs, and block boundaries matter only to
  // dl_chan and dl_mf.
  wire unused_inputs = &{1'b0, turn_llr_bytes, tile_first_of_block, tile_last_of_block};

  // The kill broadcast is registered before it touches anything, so a kill
  // lands in every part of dl_tile one cycle after dl_jobq sends it.
  // dl_tile_iq keeps its own copy, because it masks its IQ valid with it.
  reg kill_valid_reg;
  reg [`DL_JOB_W-1:0] kill_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
      kill_job_reg   <= {`DL_JOB_W{1'b0}};
    end else begin
      kill_valid_reg <= kill_valid;
      kill_job_reg   <= kill_job;
    end
  end

  // Admission
  //
  // dl_tile_turns and dl_tile_iq both answer from flops. dl_jobq offers a
  // tile only after its turn and before the next one, so the ready does not
  // look at the offered job, which would be a path from input to output. The
  // job compare only gates what dl_tile_iq takes.
  wire iq_adm_ready;
  wire adm_open;
  wire [`DL_JOB_W-1:0] adm_job;
  wire [`DL_TAG_W-1:0] adm_tag;
  wire [`DL_ADDR_W-1:0] adm_win_base;
  wire [`DL_ADDR_W-1:0] adm_win_limit;
  wire adm_match = adm_open && (adm_job == tile_job);

  assign tile_ready = iq_adm_ready && adm_open;
  wire admit = tile_valid && tile_ready;

  dl_tile_iq u_iq (
      .clk(clk),
      .rst_n(rst_n),
      .adm_valid(tile_valid && adm_match),
      .adm_ready(iq_adm_ready),
      .adm_job(tile_job),
      .adm_cell(tile_cell),
      .adm_iq_addr(tile_iq_addr),
      .adm_beats(tile_beats),
      .adm_streams(tile_streams),
      .adm_symbols(tile_symbols),
      .adm_tag(adm_tag),
      .adm_win_base(adm_win_base),
      .adm_win_limit(adm_win_limit),
      .irc_valid(irc_valid),
      .irc_ready(irc_ready),
      .irc_addr(irc_addr),
      .irc_beats(irc_beats),
      .irc_dest_index(irc_dest_index),
      .irc_job(irc_job),
      .irc_cell(irc_cell),
      .irc_win_base(irc_win_base),
      .irc_win_limit(irc_win_limit),
      .rdd_valid(rdd_valid),
      .rdd_dest(rdd_dest),
      .rdd_dest_index(rdd_dest_index),
      .rdd_beat(rdd_beat),
      .rdd_data(rdd_data),
      .rdd_job(rdd_job),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .iq_valid(iq_valid),
      .iq_ready(iq_ready),
      .iq_data(iq_data),
      .iq_first(iq_first),
      .iq_last(iq_last),
      .iq_re(iq_re),
      .iq_tile_last_re(iq_tile_last_re),
      .iq_job(iq_job),
      .iq_tag(iq_tag),
      .chan_h_rd(chan_h_rd),
      .chan_h_entry(chan_h_entry),
      .chan_h_beat(chan_h_beat),
      .chan_h_data(chan_h_data),
      .h_use_entry(h_use_entry)
  );

  // Turn table and staging
  wire tail_valid;
  wire tail_complete;
  wire tail_killed;
  wire [`DL_TURN_INDEX_W-1:0] tail_index;
  wire [`DL_JOB_W-1:0] tail_job;
  wire [`DL_CELL_W-1:0] tail_cell;
  wire [`DL_TURN_TILES_W-1:0] tail_ntiles;
  wire [`DL_PRB_W-1:0] tail_prb0;
  wire [`DL_PRB_W-1:0] tail_block0;
  wire [`DL_TURN_TILES_W-1:0] tail_nblocks;
  wire [`DL_LAYERS_W-1:0] tail_layers;
  wire [`DL_QM_VEC_W-1:0] tail_qm;
  wire [`DL_SYMBOLS_W-1:0] tail_symbols;
  wire [`DL_PRB_W-1:0] tail_prb_count;
  wire [`DL_ADDR_W-1:0] tail_llr_addr;
  wire [`DL_STRIDE_W-1:0] tail_llr_stride;
  wire [`DL_ADDR_W-1:0] tail_sinr_addr;
  wire [`DL_ADDR_W-1:0] tail_win_base;
  wire [`DL_ADDR_W-1:0] tail_win_limit;
  wire [`DL_STAGE_GROUP_W-1:0] tail_base_group;
  wire [`DL_ROW_GROUPS_W-1:0] tail_row_groups;
  wire release_symbol;
  wire release_tail;

  wire stage_rd_en;
  wire [`DL_STAGE_GROUP_W-1:0] stage_rd_group;
  wire [`DL_STAGE_BANKS*N_LAYERS*`DL_RE_LLR_W-1:0] stage_rd_data;
  wire sinr_rd_en;
  wire [`DL_SINR_ADDR_W-1:0] sinr_rd_addr;
  wire [`DL_SINR_REC_W-1:0] sinr_rd_data;

  dl_tile_turns #(
      .N_LAYERS(N_LAYERS)
  ) u_turns (
      .clk(clk),
      .rst_n(rst_n),
      .turn_valid(turn_valid),
      .turn_ready(turn_ready),
      .turn_job(turn_job),
      .turn_cell(turn_cell),
      .turn_ntiles(turn_ntiles),
      .turn_prb0(turn_prb0),
      .turn_block0(turn_block0),
      .turn_nblocks(turn_nblocks),
      .turn_layers(turn_layers),
      .turn_qm(turn_qm),
      .turn_symbols(turn_symbols),
      .turn_prb_count(turn_prb_count),
      .turn_llr_addr(turn_llr_addr),
      .turn_llr_stride(turn_llr_stride),
      .turn_sinr_addr(turn_sinr_addr),
      .turn_win_base(turn_win_base),
      .turn_win_limit(turn_win_limit),
      .adm_fire(admit),
      .adm_open(adm_open),
      .adm_job(adm_job),
      .adm_tag(adm_tag),
      .adm_win_base(adm_win_base),
      .adm_win_limit(adm_win_limit),
      .llr_valid(llr_valid),
      .llr_ready(llr_ready),
      .llr_job(llr_job),
      .llr_tag(llr_tag),
      .llr_re(llr_re),
      .llr_data(llr_data),
      .sinr_valid(sinr_valid),
      .sinr_ready(sinr_ready),
      .sinr_job(sinr_job),
      .sinr_block(sinr_block),
      .sinr_data(sinr_data),
      .kill_valid(kill_valid_reg),
      .kill_job(kill_job_reg),
      .tail_valid(tail_valid),
      .tail_complete(tail_complete),
      .tail_killed(tail_killed),
      .tail_index(tail_index),
      .tail_job(tail_job),
      .tail_cell(tail_cell),
      .tail_ntiles(tail_ntiles),
      .tail_prb0(tail_prb0),
      .tail_block0(tail_block0),
      .tail_nblocks(tail_nblocks),
      .tail_layers(tail_layers),
      .tail_qm(tail_qm),
      .tail_symbols(tail_symbols),
      .tail_prb_count(tail_prb_count),
      .tail_llr_addr(tail_llr_addr),
      .tail_llr_stride(tail_llr_stride),
      .tail_sinr_addr(tail_sinr_addr),
      .tail_win_base(tail_win_base),
      .tail_win_limit(tail_win_limit),
      .tail_base_group(tail_base_group),
      .tail_row_groups(tail_row_groups),
      .release_symbol(release_symbol),
      .release_tail(release_tail),
      .stage_rd_en(stage_rd_en),
      .stage_rd_group(stage_rd_group),
      .stage_rd_data(stage_rd_data),
      .sinr_rd_en(sinr_rd_en),
      .sinr_rd_addr(sinr_rd_addr),
      .sinr_rd_data(sinr_rd_data)
  );

  // Drain
  wire req_valid;
  wire req_sinr;
  wire [`DL_LAYER_INDEX_W-1:0] req_layer;
  wire [`DL_QM_W-1:0] req_qm;
  wire [`DL_PACK_COUNT_W-1:0] req_count;
  wire req_first;
  wire req_last;
  wire [`DL_ROW_OFFSET_W-1:0] req_offset;
  wire [`DL_PACK_ROOM_W-1:0] pack_room;
  wire pack_busy;

  dl_tile_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .tail_valid(tail_valid),
      .tail_complete(tail_complete),
      .tail_killed(tail_killed),
      .tail_index(tail_index),
      .tail_job(tail_job),
      .tail_cell(tail_cell),
      .tail_ntiles(tail_ntiles),
      .tail_prb0(tail_prb0),
      .tail_block0(tail_block0),
      .tail_nblocks(tail_nblocks),
      .tail_layers(tail_layers),
      .tail_qm(tail_qm),
      .tail_symbols(tail_symbols),
      .tail_prb_count(tail_prb_count),
      .tail_llr_addr(tail_llr_addr),
      .tail_llr_stride(tail_llr_stride),
      .tail_sinr_addr(tail_sinr_addr),
      .tail_win_base(tail_win_base),
      .tail_win_limit(tail_win_limit),
      .tail_base_group(tail_base_group),
      .tail_row_groups(tail_row_groups),
      .release_symbol(release_symbol),
      .release_tail(release_tail),
      .stage_rd_en(stage_rd_en),
      .stage_rd_group(stage_rd_group),
      .sinr_rd_en(sinr_rd_en),
      .sinr_rd_addr(sinr_rd_addr),
      .req_valid(req_valid),
      .req_sinr(req_sinr),
      .req_layer(req_layer),
      .req_qm(req_qm),
      .req_count(req_count),
      .req_first(req_first),
      .req_last(req_last),
      .req_offset(req_offset),
      .room(pack_room),
      .pack_busy(pack_busy),
      .wrc_valid(wrc_valid),
      .wrc_ready(wrc_ready),
      .wrc_addr(wrc_addr),
      .wrc_beats(wrc_beats),
      .wrc_job(wrc_job),
      .wrc_cell(wrc_cell),
      .wrc_win_base(wrc_win_base),
      .wrc_win_limit(wrc_win_limit),
      .wrc_tag(wrc_tag),
      .wrs_valid(wrs_valid),
      .wrs_src(wrs_src),
      .wrs_error(wrs_error),
      .wrs_err_addr(wrs_err_addr),
      .wrs_err_window(wrs_err_window),
      .wrs_err_first(wrs_err_first),
      .wrs_err_end(wrs_err_end),
      .wrs_tag(wrs_tag),
      .kill_valid(kill_valid_reg),
      .kill_job(kill_job_reg),
      .turn_done_valid(turn_done_valid),
      .turn_done_job(turn_done_job),
      .turn_done_error(turn_done_error),
      .turn_done_err_addr(turn_done_err_addr),
      .turn_done_err_window(turn_done_err_window),
      .turn_done_res(turn_done_res)
  );

  dl_tile_pack #(
      .N_LAYERS(N_LAYERS)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_sinr(req_sinr),
      .req_layer(req_layer),
      .req_qm(req_qm),
      .req_count(req_count),
      .req_first(req_first),
      .req_last(req_last),
      .req_offset(req_offset),
      .room(pack_room),
      .busy(pack_busy),
      .stage_rd_data(stage_rd_data),
      .sinr_rd_data(sinr_rd_data),
      .wrd_valid(wrd_valid),
      .wrd_ready(wrd_ready),
      .wrd_data(wrd_data),
      .wrd_strb(wrd_strb)
  );

endmodule
