// Bound assertions of dl_tile: handshakes, turn accounting and kill
`include "dl_defs.vh"

module dl_tile_checker (
    input logic clk,
    input logic rst_n,
    input logic turn_valid,
    input logic turn_ready,
    input logic [`DL_JOB_W-1:0] turn_job,
    input logic [3:0] turn_ntiles,
    input logic tile_valid,
    input logic tile_ready,
    input logic [`DL_JOB_W-1:0] tile_job,
    input logic [`DL_ADDR_W-1:0] tile_iq_addr,
    input logic [`DL_BEATS_W-1:0] tile_beats,
    input logic tile_matched,
    input logic turn_done_valid,
    input logic release_tail,
    input logic [8:0] staging_used,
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
    input logic wrd_valid,
    input logic wrd_ready,
    input logic [`DL_DATA_W-1:0] wrd_data,
    input logic [`DL_STRB_W-1:0] wrd_strb,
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
  )) || (kill_valid && kill_job == $past(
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

  // LLRs arrive only for a reserved turn, and none of a job after its kill
  a_llr_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid && !(kill_valid && kill_job == llr_job) |-> turn_table_valid[llr_tag[5:3]]);

  a_kill_iq :
  assert property (@(posedge clk) disable iff (!rst_n)
    kill_valid |-> !(iq_valid && iq_job == kill_job));

endmodule

bind dl_tile dl_tile_checker u_dl_tile_checker (
    .clk(clk),
    .rst_n(rst_n),
    .turn_valid(turn_valid),
    .turn_ready(turn_ready),
    .turn_job(turn_job),
    .turn_ntiles(turn_ntiles),
    .tile_valid(tile_valid),
    .tile_ready(tile_ready),
    .tile_job(tile_job),
    .tile_iq_addr(tile_iq_addr),
    .tile_beats(tile_beats),
    .tile_matched(adm_match),
    .turn_done_valid(turn_done_valid),
    .release_tail(release_tail),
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
    .wrd_valid(wrd_valid),
    .wrd_ready(wrd_ready),
    .wrd_data(wrd_data),
    .wrd_strb(wrd_strb),
    .kill_valid(kill_valid),
    .kill_job(kill_job)
);
