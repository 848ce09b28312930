// Bound assertions of dl_cmpl: record writes, ring index and handshakes
`include "dl_defs.vh"
`ifndef DL_RING_IDX_W
`define DL_RING_IDX_W 11
`endif

module dl_cmpl_checker #(
    parameter int IW = 11
) (
    input logic clk,
    input logic rst_n,
    input logic cmp_valid,
    input logic cmp_ready,
    input logic wrc_valid,
    input logic wrc_ready,
    input logic [`DL_ADDR_W-1:0] wrc_addr,
    input logic [`DL_BEATS_W-1:0] wrc_beats,
    input logic wrd_valid,
    input logic wrd_ready,
    input logic [`DL_DATA_W-1:0] wrd_data,
    input logic [`DL_STRB_W-1:0] wrd_strb,
    input logic wrs_valid,
    input logic wrs_src,
    input logic [2:0] state_reg,
    input logic wrc_done_reg,
    input logic early_done_reg,
    input logic write_good,
    input logic [`DL_CELL_W-1:0] rec_cell_reg,
    input logic [`DL_NCELLS*IW-1:0] cell_cring_prod,
    input logic [`DL_NCELLS-1:0] cell_cring_clear,
    input logic retire_valid,
    input logic [`DL_CELL_W-1:0] retire_cell,
    input logic retire_failed,
    input logic [`DL_CELL_W-1:0] cmp_cell,
    input logic wrs_error,
    input logic [`DL_CELL_W-1:0] wrc_cell,
    input logic [`DL_ADDR_W-1:0] wrc_win_base,
    input logic [`DL_ADDR_W-1:0] wrc_win_limit,
    input logic [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_base,
    input logic [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_limit,
    input logic [`DL_NCELLS*`DL_ADDR_W-1:0] cell_cring_base,
    input logic [`DL_NCELLS*IW-1:0] cell_cring_size,
    input logic [`DL_NCELLS*32-1:0] cell_cnt_iters,
    input logic [`DL_NCELLS*32-1:0] cell_cnt_degraded,
    input logic [`DL_NCELLS*32-1:0] cell_cnt_jobs
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_ISSUE = 3'd2;
  localparam logic [2:0] ST_WAIT = 3'd3;

  // Write command and data hold until taken
  a_wrc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrc_valid && !wrc_ready |=> wrc_valid && $stable(
      wrc_addr
  ));

  a_wrd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrd_valid && !wrd_ready |=> wrd_valid && $stable(
      {wrd_data, wrd_strb}
  ));

  // A record is one beat with exactly one 32-byte half enabled
  a_record_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrc_valid |-> wrc_beats == 1 && wrc_addr[5:0] == 6'd0);

  a_record_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrd_valid |-> wrd_strb == {{32{1'b0}}, {32{1'b1}}} || wrd_strb == {{32{1'b1}}, {32{1'b0}}});

  // One record at a time
  a_take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && cmp_ready |-> state_reg == ST_IDLE);

  // A refused command may be answered before its data beat is taken
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrs_valid && wrs_src |-> (state_reg == ST_WAIT && !early_done_reg) ||
      (state_reg == ST_ISSUE && wrc_done_reg && !early_done_reg && wrs_error));

  // CRING_PROD moves by one, only after a good response or a ring size write. The first cycle
  // after a one-cycle reset is left out, because $past then holds the value from before the reset.
  for (genvar c = 0; c < `DL_NCELLS; c++) begin : g_cell
    a_prod_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !$stable(
        cell_cring_prod[c*IW+:IW]
    ) |-> $past(
        cell_cring_clear[c]
    ) || ($past(
        write_good
    ) && $past(
        rec_cell_reg
    ) == c));
  end

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |=> !retire_valid);

  // The completion in hand: one record write, one retire for its own cell,
  // and a good retire only after a good response
  logic held;
  logic [`DL_CELL_W-1:0] held_cell;
  logic cmd_sent;
  logic data_sent;
  logic response_good;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      cmd_sent <= 1'b0;
      data_sent <= 1'b0;
      response_good <= 1'b0;
    end else begin
      if (cmp_valid && cmp_ready) begin
        held <= 1'b1;
        held_cell <= cmp_cell;
        cmd_sent <= 1'b0;
        data_sent <= 1'b0;
        response_good <= 1'b0;
      end else if (retire_valid) begin
        held <= 1'b0;
      end
      if (wrc_valid && wrc_ready) cmd_sent <= 1'b1;
      if (wrd_valid && wrd_ready) data_sent <= 1'b1;
      if (wrs_valid && wrs_src) response_good <= !wrs_error;
    end
  end

  a_cmpl_one_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_ready |-> !held || retire_valid);
  a_cmpl_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> held && retire_cell == held_cell);
  a_cmpl_retire_good :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid && !retire_failed |-> response_good);
  a_cmpl_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wrc_valid && wrc_ready |-> held && !cmd_sent && wrc_cell == held_cell) and
    (wrd_valid && wrd_ready |-> held && !data_sent));

  // The record goes to entry CRING_PROD mod CRING_SIZE of its cell, and
  // CRING_PROD moves by one with the good response
  logic [IW-1:0] held_size;
  logic [IW-1:0] held_prod;
  logic [`DL_ADDR_W-1:0] entry_addr;

  always_comb begin
    held_size = cell_cring_size[held_cell*IW+:IW];
    held_prod = cell_cring_prod[held_cell*IW+:IW];
    entry_addr = cell_cring_base[held_cell*`DL_ADDR_W+:`DL_ADDR_W] +
        {{(`DL_ADDR_W - IW - 5) {1'b0}}, held_prod & (held_size - 1'b1), 5'd0};
  end

  a_cmpl_ring_entry :
  assert property (@(posedge clk) disable iff (!rst_n) wrc_valid && wrc_ready |->
      wrc_addr == {entry_addr[`DL_ADDR_W-1:6], 6'd0} &&
      wrd_strb == (entry_addr[5] ? {{32{1'b1}}, 32'd0} : {32'd0, {32{1'b1}}}));
  a_cmpl_prod_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_good && !cell_cring_clear[rec_cell_reg] |=>
      cell_cring_prod[$past(rec_cell_reg)*IW+:IW] ==
      (($past(held_prod) + 1'b1) & (({$past(held_size), 1'b0}) - 1'b1)));

  // Counters only grow, by at most one RE or one record per cycle
  logic reset_seen;
  always_ff @(posedge clk) reset_seen <= rst_n;

  for (genvar c = 0; c < `DL_NCELLS; c++) begin : g_count
    a_iters_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cell_cnt_iters[c*32+:32] - $past(cell_cnt_iters[c*32+:32]) < 32'd32);

    a_degraded_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cell_cnt_degraded[c*32+:32] - $past(cell_cnt_degraded[c*32+:32]) <= 32'd1);

    a_jobs_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cell_cnt_jobs[c*32+:32] - $past(cell_cnt_jobs[c*32+:32]) <= 32'd1);
  end


  // The record's window is a copy taken in ST_PREP, and must match the
  // cell's window registers while the command is offered
  a_wrc_win_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrc_valid |-> wrc_win_base == cell_win_base[wrc_cell*`DL_ADDR_W+:`DL_ADDR_W] &&
      wrc_win_limit == cell_win_limit[wrc_cell*`DL_ADDR_W+:`DL_ADDR_W]);

endmodule

bind dl_cmpl dl_cmpl_checker #(
    .IW(`DL_RING_IDX_W)
) u_dl_cmpl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmp_valid(cmp_valid),
    .cmp_ready(cmp_ready),
    .wrc_valid(wrc_valid),
    .wrc_ready(wrc_ready),
    .wrc_addr(wrc_addr),
    .wrc_beats(wrc_beats),
    .wrd_valid(wrd_valid),
    .wrd_ready(wrd_ready),
    .wrd_data(wrd_data),
    .wrd_strb(wrd_strb),
    .wrs_valid(wrs_valid),
    .wrs_src(wrs_src),
    .state_reg(state_reg),
    .wrc_done_reg(wrc_done_reg),
    .early_done_reg(early_done_reg),
    .write_good(write_good),
    .rec_cell_reg(rec_cell_reg),
    .cell_cring_prod(cell_cring_prod),
    .cell_cring_clear(cell_cring_clear),
    .retire_valid(retire_valid),
    .retire_cell(retire_cell),
    .retire_failed(retire_failed),
    .cmp_cell(cmp_cell),
    .wrs_error(wrs_error),
    .wrc_cell(wrc_cell),
    .wrc_win_base(wrc_win_base),
    .wrc_win_limit(wrc_win_limit),
    .cell_win_base(cell_win_base),
    .cell_win_limit(cell_win_limit),
    .cell_cring_base(cell_cring_base),
    .cell_cring_size(cell_cring_size),
    .cell_cnt_iters(cell_cnt_iters),
    .cell_cnt_degraded(cell_cnt_degraded),
    .cell_cnt_jobs(cell_cnt_jobs)
);
