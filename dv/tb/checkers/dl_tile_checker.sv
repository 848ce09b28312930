// Bound assertions of dl_tile: handshakes, turn accounting and kill
`include "dl_defs.vh"

module dl_tile_checker (
    input logic clk,
    input logic rst_n,
    input logic turn_valid,
    input logic turn_ready,
    input logic [`DL_JOB_W-1:0] turn_job,
    input logic [`DL_TURN_TILES_W-1:0] turn_ntiles,
    input logic [`DL_CELL_W-1:0] turn_cell,
    input logic [`DL_PRB_W-1:0] turn_prb0,
    input logic [`DL_PRB_W-1:0] turn_block0,
    input logic [`DL_TURN_TILES_W-1:0] turn_nblocks,
    input logic [`DL_SYMBOLS_W-1:0] turn_symbols,
    input logic tile_valid,
    input logic tile_ready,
    input logic [`DL_JOB_W-1:0] tile_job,
    input logic [`DL_ADDR_W-1:0] tile_iq_addr,
    input logic [`DL_BEATS_W-1:0] tile_beats,
    input logic tile_matched,
    input logic turn_done_valid,
    input logic release_tail,
    input logic [`DL_TURN_RES_W-1:0] turn_done_res,
    input logic [`DL_TURN_TILES_W-1:0] tail_ntiles,
    input logic [`DL_SYMBOLS_W-1:0] tail_symbols,
    input logic [`DL_LAYERS_W-1:0] tail_layers,
    input logic turn_done_error,
    input logic [`DL_JOB_W-1:0] turn_done_job,
    input logic [`DL_NJOBS-1:0] drain_failed_hold,
    input logic [`DL_STAGE_GROUP_W-1:0] staging_used,
    input logic irc_valid,
    input logic irc_ready,
    input logic [`DL_ADDR_W-1:0] irc_addr,
    input logic [`DL_BEATS_W-1:0] irc_beats,
    input logic iq_valid,
    input logic iq_ready,
    input logic [`DL_DATA_W-1:0] iq_data,
    input logic [`DL_RE_W-1:0] iq_re,
    input logic [`DL_JOB_W-1:0] iq_job,
    input logic [`DL_TAG_W-1:0] iq_tag,
    input logic llr_valid,
    input logic [`DL_JOB_W-1:0] llr_job,
    input logic [`DL_TAG_W-1:0] llr_tag,
    input logic [7:0] turn_table_valid,
    input logic wrc_valid,
    input logic wrc_ready,
    input logic [`DL_ADDR_W-1:0] wrc_addr,
    input logic [`DL_BEATS_W-1:0] wrc_beats,
    input logic [`DL_JOB_W-1:0] wrc_job,
    input logic [`DL_WR_TAG_W-1:0] wrc_tag,
    input logic wrd_valid,
    input logic wrd_ready,
    input logic [`DL_DATA_W-1:0] wrd_data,
    input logic [`DL_STRB_W-1:0] wrd_strb,
    input logic wrs_valid,
    input logic wrs_src,
    input logic wrs_error,
    input logic [`DL_BEATS_W-1:0] wrs_err_first,
    input logic [`DL_BEATS_W-1:0] wrs_err_end,
    input logic [`DL_WR_TAG_W-1:0] wrs_tag,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job
);

  localparam int STAGE_GROUPS = 2 * 14 * 12;
  localparam int SLOT_BEATS = 384;

  logic [3:0] turns_open;

  always_ff @(posedge clk) begin
    if (!rst_n) turns_open <= '0;
    else turns_open <= turns_open + 4'(turn_valid && turn_ready) - 4'(turn_done_valid);
  end

  // dl_tile registers the kill broadcast, so a kill lands one cycle after the
  // pulse. A killed job number stays marked until a new job takes it with its
  // first turn.
  logic kill_landed;
  logic [`DL_JOB_W-1:0] kill_landed_job;
  logic [`DL_NJOBS-1:0] job_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_landed <= 1'b0;
      kill_landed_job <= '0;
      job_killed <= '0;
    end else begin
      kill_landed <= kill_valid;
      kill_landed_job <= kill_job;
      if (turn_valid && turn_ready) job_killed[turn_job] <= 1'b0;
      if (kill_landed) job_killed[kill_landed_job] <= 1'b1;
    end
  end

  // REs done of the draining turn, worked out from the write statuses. A row
  // status names the span of beats that were not written, failed or dropped
  // after a kill, with or without an error, and every tile with a byte in
  // that span is lost. Nothing counts unless every row was issued.
  function automatic logic [7:0] failed_tiles(input logic [`DL_BEATS_W-1:0] first,
                                              input logic [`DL_BEATS_W-1:0] last_end,
                                              input logic [`DL_WR_TAG_W-1:0] tag);
    int tile_bytes = 24 * (int'(tag[7:6]) + 1);
    int low = int'(first) * 64 - int'(tag[5:0]);
    int high = int'(last_end) * 64 - int'(tag[5:0]) - 1;
    failed_tiles = '0;
    if (low < 0) low = 0;
    for (int t = 0; t < 8; t++) begin
      if (t >= low / tile_bytes && t <= high / tile_bytes) failed_tiles[t] = 1'b1;
    end
  endfunction

  logic [7:0] lost_tiles;
  int rows_issued;
  int good_tiles;
  logic [`DL_TURN_RES_W-1:0] res_expected;

  always_comb begin
    good_tiles = 0;
    for (int t = 0; t < 8; t++) if (t < int'(tail_ntiles) && !lost_tiles[t]) good_tiles++;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_tiles <= '0;
      rows_issued <= 0;
      res_expected <= '0;
    end else if (release_tail) begin
      lost_tiles <= '0;
      rows_issued <= 0;
      res_expected <= (rows_issued == int'(tail_layers) * int'(tail_symbols)) ?
          `DL_TURN_RES_W'(good_tiles * int'(tail_symbols) * 12) : '0;
    end else begin
      if (wrc_valid && wrc_ready && wrc_tag[8]) rows_issued <= rows_issued + 1;
      if (wrs_valid && wrs_src == `DL_WR_TILE && wrs_tag[8] && wrs_err_first < wrs_err_end)
        lost_tiles <= lost_tiles | failed_tiles(wrs_err_first, wrs_err_end, wrs_tag);
    end
  end

  // A tile is offered only after its turn was accepted, and it fits a slot
  a_tile_has_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    tile_valid && !(kill_valid && kill_job == tile_job) |-> tile_matched);

  a_tile_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    tile_valid |-> tile_beats != 0 && tile_beats <= SLOT_BEATS);

  a_turn_ntiles :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_valid |-> turn_ntiles >= 1 && turn_ntiles <= 8);

  // dl_tile_turns checks the fit of a turn a cycle before it takes it, so an
  // offer may only be withdrawn, never changed
  a_turn_offer_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_valid && !turn_ready |=> !turn_valid || $stable(
      {turn_job, turn_cell, turn_ntiles, turn_prb0, turn_block0, turn_nblocks, turn_symbols}
  ));

  // Our own outputs hold until taken; IQ of a job may vanish only on its kill
  a_irc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    irc_valid && !irc_ready |=> irc_valid && $stable(
      {irc_addr, irc_beats}
  ));

  a_iq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    iq_valid && !iq_ready |=> (iq_valid && $stable(
      {iq_data, iq_re, iq_job, iq_tag}
  )) || (kill_landed && kill_landed_job == $past(
      iq_job
  )));

  a_wrc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrc_valid && !wrc_ready |=> wrc_valid && $stable(
      {wrc_addr, wrc_beats}
  ));

  a_wrd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrd_valid && !wrd_ready |=> wrd_valid && $stable(
      {wrd_data, wrd_strb}
  ));

  a_wrd_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wrd_valid |-> wrd_strb != '0);

  a_wrc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrc_valid |-> wrc_addr[5:0] == 6'd0 && wrc_beats != 0);

  // Exactly one turn_done per accepted turn
  a_turn_done_balance :
  assert property (@(posedge clk) disable iff (!rst_n) turn_done_valid |-> turns_open != 0);

  a_turns_bound :
  assert property (@(posedge clk) disable iff (!rst_n) turns_open <= 8);

  a_turn_done_release :
  assert property (@(posedge clk) disable iff (!rst_n) turn_done_valid |-> $past(release_tail));

  a_staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n) staging_used <= STAGE_GROUPS);

  // Every admitted tile sends its IQ command, in admission order and at most
  // five tiles behind (four waiting and one offered), whether or not it was
  // killed meanwhile
  logic [`DL_ADDR_W+`DL_BEATS_W-1:0] admitted_tiles[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_tiles.delete();
    end else begin
      if (irc_valid && irc_ready) begin
        if (admitted_tiles.size() == 0) $error("dl_tile_checker: IQ command without an admitted tile");
        else if (admitted_tiles[0] != {irc_addr, irc_beats})
          $error("dl_tile_checker: IQ command %h out of admission order, expected %h", irc_addr,
                 admitted_tiles[0][`DL_ADDR_W+`DL_BEATS_W-1:`DL_BEATS_W]);
        else void'(admitted_tiles.pop_front());
      end
      if (tile_valid && tile_ready) admitted_tiles.push_back({tile_iq_addr, tile_beats});
      if (admitted_tiles.size() > 5)
        $error("dl_tile_checker: %0d admitted tiles without an IQ command", admitted_tiles.size());
    end
  end

  // LLRs arrive only for a reserved turn, and none of a job after its kill
  a_llr_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid && !(kill_valid && kill_job == llr_job) |-> turn_table_valid[llr_tag[5:3]]);

  a_kill_iq :
  assert property (@(posedge clk) disable iff (!rst_n)
    iq_valid |-> !job_killed[iq_job] && !(kill_landed && kill_landed_job == iq_job));

  // No new write command of a job once its kill has landed
  a_kill_wrc :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrc_valid && !$past(
      wrc_valid && !wrc_ready
  ) |-> !job_killed[wrc_job]);

  // A failed span always holds at least one beat
  a_wrs_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrs_valid && wrs_src == `DL_WR_TILE && wrs_error |-> wrs_err_first < wrs_err_end);

  // A job whose turn failed a write is held only until its kill lands, each
  // job on its own
  int failed_hold_cycles[`DL_NJOBS];

  for (genvar j = 0; j < `DL_NJOBS; j++) begin : g_failed_job
    always_ff @(posedge clk) begin
      if (!rst_n || !drain_failed_hold[j]) failed_hold_cycles[j] <= 0;
      else failed_hold_cycles[j] <= failed_hold_cycles[j] + 1;
    end

    a_failed_hold_bound :
    assert property (@(posedge clk) disable iff (!rst_n) failed_hold_cycles[j] < 64);
  end

  // After a failed turn report and before the job's kill lands, no write
  // command of the job is offered, whatever other jobs fail meanwhile
  logic [`DL_NJOBS-1:0] write_failed_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_failed_open <= '0;
    end else begin
      if (turn_done_valid && turn_done_error && !job_killed[turn_done_job] &&
          !(kill_landed && kill_landed_job == turn_done_job))
        write_failed_open[turn_done_job] <= 1'b1;
      if (kill_landed) write_failed_open[kill_landed_job] <= 1'b0;
    end
  end

  a_failed_no_wrc :
  assert property (@(posedge clk) disable iff (!rst_n) wrc_valid |-> !write_failed_open[wrc_job]);

  // REs done count exactly the tiles whose every row burst came back OKAY
  a_turn_done_res :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_done_valid |-> turn_done_res == res_expected);

endmodule

bind dl_tile dl_tile_checker u_dl_tile_checker (
    .clk(clk),
    .rst_n(rst_n),
    .turn_valid(turn_valid),
    .turn_ready(turn_ready),
    .turn_job(turn_job),
    .turn_ntiles(turn_ntiles),
    .turn_cell(turn_cell),
    .turn_prb0(turn_prb0),
    .turn_block0(turn_block0),
    .turn_nblocks(turn_nblocks),
    .turn_symbols(turn_symbols),
    .tile_valid(tile_valid),
    .tile_ready(tile_ready),
    .tile_job(tile_job),
    .tile_iq_addr(tile_iq_addr),
    .tile_beats(tile_beats),
    .tile_matched(adm_match),
    .turn_done_valid(turn_done_valid),
    .release_tail(release_tail),
    .turn_done_res(turn_done_res),
    .tail_ntiles(tail_ntiles),
    .tail_symbols(tail_symbols),
    .tail_layers(tail_layers),
    .turn_done_error(turn_done_error),
    .turn_done_job(turn_done_job),
    .drain_failed_hold(u_drain.failed_reg),
    .staging_used(u_turns.used_groups_reg),
    .irc_valid(irc_valid),
    .irc_ready(irc_ready),
    .irc_addr(irc_addr),
    .irc_beats(irc_beats),
    .iq_valid(iq_valid),
    .iq_ready(iq_ready),
    .iq_data(iq_data),
    .iq_re(iq_re),
    .iq_job(iq_job),
    .iq_tag(iq_tag),
    .llr_valid(llr_valid),
    .llr_job(llr_job),
    .llr_tag(llr_tag),
    .turn_table_valid(u_turns.valid_reg),
    .wrc_valid(wrc_valid),
    .wrc_ready(wrc_ready),
    .wrc_addr(wrc_addr),
    .wrc_beats(wrc_beats),
    .wrc_job(wrc_job),
    .wrc_tag(wrc_tag),
    .wrd_valid(wrd_valid),
    .wrd_ready(wrd_ready),
    .wrd_data(wrd_data),
    .wrd_strb(wrd_strb),
    .wrs_valid(wrs_valid),
    .wrs_src(wrs_src),
    .wrs_error(wrs_error),
    .wrs_err_first(wrs_err_first),
    .wrs_err_end(wrs_err_end),
    .wrs_tag(wrs_tag),
    .kill_valid(kill_valid),
    .kill_job(kill_job)
);
