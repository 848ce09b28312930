// Formal wrapper of dl_cmpl: one record per completion, in ring order per cell
`include "dl_defs.vh"

module dl_cmpl_formal (
    input logic clk,
    input logic [`DL_CELL_W-1:0] track_cell,

    input logic cmp_valid,
    input logic [`DL_JOB_W-1:0] cmp_job,
    input logic [`DL_CELL_W-1:0] cmp_cell,
    input logic [`DL_STATUS_W-1:0] cmp_status,
    input logic racc_valid,
    input logic [`DL_CELL_W-1:0] racc_cell,
    input logic [`DL_ITERS_W-1:0] racc_iters,
    input logic racc_degraded,
    input logic wrc_ready,
    input logic wrd_ready,
    input logic wrs_valid,
    input logic wrs_src,
    input logic wrs_error,
    input logic wrs_err_window,
    input logic [`DL_ADDR_W-1:0] cring_base,
    input logic [3:0] cring_log2,
    input logic [`DL_NCELLS-1:0] cell_cring_clear,
    input logic [`DL_NCELLS*32-1:0] cell_coalesce,
    input logic [`DL_NCELLS-1:0] cell_halted
);

  localparam int NCELLS = `DL_NCELLS;
  localparam int IW = `DL_RING_IDX_W;

  logic rst_n;
  logic cmp_ready;
  logic wrc_valid;
  logic [`DL_ADDR_W-1:0] wrc_addr;
  logic [`DL_BEATS_W-1:0] wrc_beats;
  logic [`DL_JOB_W-1:0] wrc_job;
  logic [`DL_CELL_W-1:0] wrc_cell;
  logic [`DL_ADDR_W-1:0] wrc_win_base;
  logic [`DL_ADDR_W-1:0] wrc_win_limit;
  logic wrd_valid;
  logic [`DL_DATA_W-1:0] wrd_data;
  logic [`DL_STRB_W-1:0] wrd_strb;
  logic [NCELLS*IW-1:0] cell_cring_prod;
  logic retire_valid;
  logic [`DL_CELL_W-1:0] retire_cell;
  logic retire_failed;
  logic [NCELLS-1:0] irq_cmpl_set;
  logic cmpl_err_valid;
  logic [`DL_CELL_W-1:0] cmpl_err_cell;
  logic [`DL_CODE_W-1:0] cmpl_err_code;
  logic [`DL_ADDR_W-1:0] cmpl_err_addr;
  logic [NCELLS*`DL_COUNTER_W-1:0] cell_cnt_iters;
  logic [NCELLS*`DL_COUNTER_W-1:0] cell_cnt_degraded;
  logic [NCELLS*`DL_COUNTER_W-1:0] cell_cnt_jobs;
  logic cmpl_idle;

  // Every cell shares the ring base and size of the run
  wire [IW-1:0] cring_size = IW'(1) << cring_log2;

  dl_cmpl u_cmpl (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_valid(cmp_valid),
      .cmp_ready(cmp_ready),
      .cmp_job(cmp_job),
      .cmp_cell(cmp_cell),
      .cmp_status(cmp_status),
      .cmp_code(8'd0),
      .cmp_flags(8'd0),
      .cmp_tag(32'd0),
      .cmp_slot(16'd0),
      .cmp_res(32'd0),
      .cmp_iters(32'd0),
      .cmp_degraded(32'd0),
      .cmp_age(32'd0),
      .cmp_err_addr(40'd0),
      .racc_valid(racc_valid),
      .racc_cell(racc_cell),
      .racc_iters(racc_iters),
      .racc_degraded(racc_degraded),
      .wrc_valid(wrc_valid),
      .wrc_ready(wrc_ready),
      .wrc_addr(wrc_addr),
      .wrc_beats(wrc_beats),
      .wrc_job(wrc_job),
      .wrc_cell(wrc_cell),
      .wrc_win_base(wrc_win_base),
      .wrc_win_limit(wrc_win_limit),
      .wrd_valid(wrd_valid),
      .wrd_ready(wrd_ready),
      .wrd_data(wrd_data),
      .wrd_strb(wrd_strb),
      .wrs_valid(wrs_valid),
      .wrs_src(wrs_src),
      .wrs_job(4'd0),
      .wrs_error(wrs_error),
      .wrs_err_addr(40'd0),
      .wrs_err_window(wrs_err_window),
      .cell_win_base('0),
      .cell_win_limit('0),
      .cell_cring_base({NCELLS{cring_base}}),
      .cell_cring_size({NCELLS{cring_size}}),
      .cell_cring_clear(cell_cring_clear),
      .cell_coalesce(cell_coalesce),
      .cell_halted(cell_halted),
      .cell_cring_prod(cell_cring_prod),
      .retire_valid(retire_valid),
      .retire_cell(retire_cell),
      .retire_failed(retire_failed),
      .irq_cmpl_set(irq_cmpl_set),
      .cmpl_err_valid(cmpl_err_valid),
      .cmpl_err_cell(cmpl_err_cell),
      .cmpl_err_code(cmpl_err_code),
      .cmpl_err_addr(cmpl_err_addr),
      .cell_cnt_iters(cell_cnt_iters),
      .cell_cnt_degraded(cell_cnt_degraded),
      .cell_cnt_jobs(cell_cnt_jobs),
      .cmpl_idle(cmpl_idle)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  assign rst_n = !first_reg;

  // Tracked cell and ring shape, fixed for the run
  logic [`DL_CELL_W-1:0] cell_reg;
  logic [`DL_ADDR_W-1:0] base_reg;
  logic [3:0] log2_reg;

  always_ff @(posedge clk) begin
    cell_reg <= track_cell;
    base_reg <= cring_base;
    log2_reg <= cring_log2;
  end

  always_comb begin
    assume (cring_log2 >= 4'd1 && cring_log2 <= 4'd10);
    assume (first_reg || (track_cell == cell_reg && cring_base == base_reg && cring_log2 == log2_reg));
  end

  // Shadow of the completion in hand and of the write it makes
  logic held;
  logic [`DL_CELL_W-1:0] held_cell;
  logic cmd_sent;
  logic data_sent;
  logic response_seen;
  logic response_good;
  logic [IW-1:0] prod;

  wire take = cmp_valid && cmp_ready;
  wire cmd_fire = wrc_valid && wrc_ready;
  wire data_fire = wrd_valid && wrd_ready;
  wire response = wrs_valid && wrs_src == `DL_WR_CMPL;
  wire good_retire = retire_valid && !retire_failed;
  wire [IW-1:0] size_mask = cring_size - IW'(1);
  wire [IW-1:0] index_mask = (cring_size << 1) - IW'(1);

  // Write port: one response per write, after its command and, unless the
  // command was refused, after its data. A ring is resized or cleared only
  // while its cell has nothing in hand.
  always_comb begin
    if (response) assume (held && cmd_sent && (data_sent || wrs_error) && !response_seen);
    if (held) assume (!cell_cring_clear[held_cell]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      cmd_sent <= 1'b0;
      data_sent <= 1'b0;
      response_seen <= 1'b0;
      response_good <= 1'b0;
      prod <= '0;
    end else begin
      if (take) begin
        held <= 1'b1;
        held_cell <= cmp_cell;
        cmd_sent <= 1'b0;
        data_sent <= 1'b0;
        response_seen <= 1'b0;
      end else if (retire_valid) begin
        held <= 1'b0;
      end
      if (cmd_fire) cmd_sent <= 1'b1;
      if (data_fire) data_sent <= 1'b1;
      if (response) begin
        response_seen <= 1'b1;
        response_good <= !wrs_error;
      end
      if (cell_cring_clear[cell_reg]) prod <= '0;
      else if (response && !wrs_error && held_cell == cell_reg) prod <= (prod + IW'(1)) & index_mask;
    end
  end

  // The record of the tracked cell goes to entry CRING_PROD mod CRING_SIZE
  wire [IW-1:0] entry = prod & size_mask;
  wire [`DL_ADDR_W-1:0] entry_addr = base_reg + {24'd0, entry, 5'd0};

  // One completion at a time, and each one retires exactly once, for its own
  // cell, after the response of its one record write
  a_one_at_a_time :
  assert property (@(posedge clk) !rst_n || !cmp_ready || !held || retire_valid);
  a_retire_once :
  assert property (@(posedge clk) !rst_n || !retire_valid || (held && retire_cell == held_cell));
  a_retire_good :
  assert property (@(posedge clk) !rst_n || !good_retire || (response_seen && response_good));
  a_write_once :
  assert property (@(posedge clk) !rst_n || ((!cmd_fire || (held && !cmd_sent)) &&
      (!data_fire || (held && !data_sent))));
  a_write_cell :
  assert property (@(posedge clk) !rst_n || !cmd_fire || wrc_cell == held_cell);

  // Ring order: the record lands at the tracked cell's producer entry, and
  // CRING_PROD moves by one in the cycle after each good write response,
  // together with the retire
  a_ring_entry :
  assert property (@(posedge clk) !rst_n || !cmd_fire || held_cell != cell_reg ||
      wrc_addr == {entry_addr[`DL_ADDR_W-1:6], 6'd0});
  a_ring_half :
  assert property (@(posedge clk) !rst_n || !data_fire || held_cell != cell_reg ||
      wrd_strb == (entry_addr[5] ? {{32{1'b1}}, 32'd0} : {32'd0, {32{1'b1}}}));
  a_prod :
  assert property (@(posedge clk) !rst_n || cell_cring_prod[cell_reg*IW+:IW] == prod);

  // A failed record write retires as failed and halts only its own cell
  a_retire_bad :
  assert property (@(posedge clk) !rst_n || !retire_valid || !response_seen || response_good ||
      retire_failed);

  // Helper invariants on the record state machine
  logic state_ok;

  always_comb begin
    case (u_cmpl.state_reg)
      2'd0: state_ok = !held || retire_valid;
      2'd1: state_ok = held && !cmd_sent && !data_sent && !response_seen;
      2'd2: state_ok = held && cmd_sent == u_cmpl.wrc_done_reg && data_sent == u_cmpl.wrd_done_reg &&
          !(cmd_sent && data_sent) && response_seen == u_cmpl.early_done_reg &&
          (!u_cmpl.early_done_reg || (cmd_sent && u_cmpl.early_error_reg && !response_good));
      2'd3: state_ok = held && cmd_sent && data_sent && response_seen == u_cmpl.early_done_reg &&
          (!u_cmpl.early_done_reg || (u_cmpl.early_error_reg && !response_good));
      default: state_ok = 1'b0;
    endcase
    state_ok = state_ok && (u_cmpl.state_reg == 3'd0 || u_cmpl.rec_cell_reg == held_cell) &&
        (!retire_valid || (held && u_cmpl.state_reg == 3'd0)) &&
        (!held || u_cmpl.state_reg != 3'd0 || retire_valid) &&
        (u_cmpl.state_reg == 3'd0 || u_cmpl.state_reg == 3'd1 ||
         u_cmpl.rec_entry_addr_reg == base_reg + {24'd0, u_cmpl.cring_prod_reg[held_cell] & size_mask, 5'd0}) &&
        (!retire_valid || retire_failed == !(response_seen && response_good)) &&
        (u_cmpl.state_reg == 3'd0 || (u_cmpl.rec_ring_size_reg == cring_size &&
         u_cmpl.rec_ring_base_reg == base_reg));
  end

  h_state :
  assert property (@(posedge clk) !rst_n || state_ok);
  h_prod :
  assert property (@(posedge clk) !rst_n || (prod & ~index_mask) == '0);

endmodule
