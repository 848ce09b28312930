// Completion writer, interrupt coalescing and per-cell counters
//
// dl_jobq hands us one completion at a time, already in ring order per cell,
// once every access of the job has its response, and with the job's own
// iteration and degraded counts. We build the 32-byte record, write it as half
// of a 64-byte beat and advance the cell's CRING_PROD only after its own write
// response. A failed record write halts the cell, and from then on the cell's
// records are dropped until software clears the halt.
// Job slots are numbered {cell, index}, so a slot number names its cell.

`include "dl_defs.vh"

module dl_cmpl (
    input wire clk,
    input wire rst_n,

    input  wire                      cmp_valid,
    output wire                      cmp_ready,
    input  wire [     `DL_JOB_W-1:0] cmp_job,
    input  wire [    `DL_CELL_W-1:0] cmp_cell,
    input  wire [  `DL_STATUS_W-1:0] cmp_status,
    input  wire [    `DL_CODE_W-1:0] cmp_code,
    input  wire [   `DL_FLAGS_W-1:0] cmp_flags,
    input  wire [ `DL_REC_TAG_W-1:0] cmp_tag,
    input  wire [`DL_REC_SLOT_W-1:0] cmp_slot,
    input  wire [`DL_REC_WORD_W-1:0] cmp_res,
    input  wire [`DL_REC_WORD_W-1:0] cmp_iters,
    input  wire [`DL_REC_WORD_W-1:0] cmp_degraded,
    input  wire [`DL_REC_WORD_W-1:0] cmp_age,
    input  wire [    `DL_ADDR_W-1:0] cmp_err_addr,

    input wire                   racc_valid,
    input wire [ `DL_CELL_W-1:0] racc_cell,
    input wire [`DL_ITERS_W-1:0] racc_iters,
    input wire                   racc_degraded,

    output wire                   wrc_valid,
    input  wire                   wrc_ready,
    output wire [ `DL_ADDR_W-1:0] wrc_addr,
    output wire [`DL_BEATS_W-1:0] wrc_beats,
    output wire [  `DL_JOB_W-1:0] wrc_job,
    output wire [ `DL_CELL_W-1:0] wrc_cell,
    output wire [ `DL_ADDR_W-1:0] wrc_win_base,
    output wire [ `DL_ADDR_W-1:0] wrc_win_limit,
    output wire                   wrd_valid,
    input  wire                   wrd_ready,
    output wire [ `DL_DATA_W-1:0] wrd_data,
    output wire [ `DL_STRB_W-1:0] wrd_strb,
    input  wire                   wrs_valid,
    input  wire                   wrs_src,
    input  wire [  `DL_JOB_W-1:0] wrs_job,
    input  wire                   wrs_error,
    input  wire [ `DL_ADDR_W-1:0] wrs_err_addr,
    input  wire                   wrs_err_window,

    input wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_win_base,
    input wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_win_limit,
    input wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_cring_base,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_size,
    input wire [               `DL_NCELLS-1:0] cell_cring_clear,
    input wire [`DL_NCELLS*`DL_COALESCE_W-1:0] cell_coalesce,
    input wire [               `DL_NCELLS-1:0] cell_halted,

    output wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_prod,
    output wire                                 retire_valid,
    output wire [               `DL_CELL_W-1:0] retire_cell,
    output wire                                 retire_failed,
    output wire [               `DL_NCELLS-1:0] irq_cmpl_set,
    output wire                                 cmpl_err_valid,
    output wire [               `DL_CELL_W-1:0] cmpl_err_cell,
    output wire [               `DL_CODE_W-1:0] cmpl_err_code,
    output wire [               `DL_ADDR_W-1:0] cmpl_err_addr,
    output wire [ `DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_iters,
    output wire [ `DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_degraded,
    output wire [ `DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_jobs,
    output wire                                 cmpl_idle
);

  localparam NCELLS = `DL_NCELLS;
  localparam IW = `DL_RING_IDX_W;
  localparam TAG_W = `DL_REC_TAG_W;
  localparam WORD_W = `DL_REC_WORD_W;
  localparam COUNT_W = `DL_COALESCE_COUNT_W;
  localparam TIMER_W = `DL_COALESCE_TIMER_W;
  localparam CO_W = `DL_COALESCE_W;
  localparam ENTRY_SHIFT = `DL_REC_ENTRY_SHIFT;
  localparam REC_W = `DL_REC_W;
  localparam REC_BYTES = REC_W / 8;
  localparam C0_PAD_W = WORD_W - `DL_FLAGS_W - `DL_CELL_W - `DL_CODE_W - `DL_STATUS_W;
  localparam C7_PAD_W = 2 * WORD_W - `DL_REC_SLOT_W - `DL_ADDR_W;

  localparam [`DL_CODE_W-1:0] ERR_CRING_WRITE = `DL_RERR_CMPL_WRITE;
  localparam [`DL_CODE_W-1:0] ERR_CRING_WINDOW = `DL_RERR_CMPL_WINDOW;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_PREP = 2'd1;
  localparam [STATE_W-1:0] ST_ISSUE = 2'd2;
  localparam [STATE_W-1:0] ST_WAIT = 2'd3;

  integer n;

  reg [STATE_W-1:0] state_reg;

  // Record under way
  reg [`DL_CELL_W-1:0] rec_cell_reg;
  reg [`DL_JOB_W-1:0] rec_job_reg;
  reg [`DL_STATUS_W-1:0] rec_status_reg;
  reg [`DL_CODE_W-1:0] rec_code_reg;
  reg [`DL_FLAGS_W-1:0] rec_flags_reg;
  reg [TAG_W-1:0] rec_tag_reg;
  reg [`DL_REC_SLOT_W-1:0] rec_slot_reg;
  reg [WORD_W-1:0] rec_res_reg;
  reg [WORD_W-1:0] rec_age_reg;
  reg [WORD_W-1:0] rec_iters_reg;
  reg [WORD_W-1:0] rec_degraded_reg;
  reg [`DL_ADDR_W-1:0] rec_err_addr_reg;
  reg [`DL_ADDR_W-1:0] rec_entry_addr_reg;
  reg [`DL_ADDR_W-1:0] rec_win_base_reg;
  reg [`DL_ADDR_W-1:0] rec_ring_base_reg;
  reg [IW-1:0] rec_ring_size_reg;
  reg [`DL_ADDR_W-1:0] rec_win_limit_reg;
  reg rec_drop_reg;
  reg wrc_done_reg;
  reg wrd_done_reg;
  reg early_done_reg;
  reg early_error_reg;
  reg early_window_reg;
  reg retire_reg;
  reg retire_failed_reg;

  // Per-cell ring, coalescing and counters
  reg [IW-1:0] cring_prod_reg[0:NCELLS-1];
  reg [NCELLS-1:0] fail_reg;
  reg [NCELLS-1:0] halted_prev_reg;
  reg [COUNT_W-1:0] pending_reg[0:NCELLS-1];
  reg [TIMER_W-1:0] pending_age_reg[0:NCELLS-1];
  reg [NCELLS-1:0] irq_set_reg;
  reg [`DL_COUNTER_W-1:0] cnt_iters_reg[0:NCELLS-1];
  reg [`DL_COUNTER_W-1:0] cnt_degraded_reg[0:NCELLS-1];
  reg [`DL_COUNTER_W-1:0] cnt_jobs_reg[0:NCELLS-1];

  reg err_valid_reg;
  reg [`DL_CODE_W-1:0] err_code_reg;

  wire cmp_fire = cmp_valid && cmp_ready;
  wire wrc_fire = wrc_valid && wrc_ready;
  wire wrd_fire = wrd_valid && wrd_ready;
  wire wrs_mine = wrs_valid && (wrs_src == `DL_WR_CMPL);

  // A command refused by the DMA window check gets its response as soon as it
  // is refused, which can be before its data beat is taken, so a response in
  // ST_ISSUE is kept for ST_WAIT.
  wire wrs_early = state_reg == ST_ISSUE && wrs_mine;
  wire response_valid = early_done_reg || wrs_mine;
  wire response_error = early_done_reg ? early_error_reg : wrs_error;
  wire response_window = early_done_reg ? early_window_reg : wrs_err_window;
  wire write_good = state_reg == ST_WAIT && response_valid && !response_error;
  wire write_bad = state_reg == ST_WAIT && response_valid && response_error;

  // One-hot selects
  wire [NCELLS-1:0] racc_cell_hit = {{(NCELLS - 1) {1'b0}}, racc_valid} << racc_cell;
  wire [NCELLS-1:0] good_cell = {{(NCELLS - 1) {1'b0}}, write_good} << rec_cell_reg;
  wire [NCELLS-1:0] bad_cell = {{(NCELLS - 1) {1'b0}}, write_bad} << rec_cell_reg;

  // Entry address of the record
  wire [IW-1:0] rec_size = rec_ring_size_reg;
  wire [IW-1:0] rec_entry_mask = rec_size - {{(IW - 1) {1'b0}}, 1'b1};
  wire [IW-1:0] rec_entry = cring_prod_reg[rec_cell_reg] & rec_entry_mask;
  wire [`DL_ADDR_W-1:0] rec_offset = {
    {(`DL_ADDR_W - IW - ENTRY_SHIFT) {1'b0}}, rec_entry, {ENTRY_SHIFT{1'b0}}
  };
  wire [`DL_ADDR_W-1:0] rec_base = rec_ring_base_reg;

  // Record words C0 to C7
  wire [REC_W-1:0] record = {
    rec_slot_reg,
    {C7_PAD_W{1'b0}},
    rec_err_addr_reg,
    rec_degraded_reg,
    rec_iters_reg,
    rec_age_reg,
    rec_res_reg,
    rec_tag_reg,
    rec_flags_reg,
    {C0_PAD_W{1'b0}},
    rec_cell_reg,
    rec_code_reg,
    rec_status_reg
  };
  wire upper_half = rec_entry_addr_reg[ENTRY_SHIFT];

  // Record state machine
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      rec_cell_reg <= {`DL_CELL_W{1'b0}};
      rec_job_reg <= {`DL_JOB_W{1'b0}};
      rec_status_reg <= {`DL_STATUS_W{1'b0}};
      rec_code_reg <= {`DL_CODE_W{1'b0}};
      rec_flags_reg <= {`DL_FLAGS_W{1'b0}};
      rec_tag_reg <= {TAG_W{1'b0}};
      rec_slot_reg <= {`DL_REC_SLOT_W{1'b0}};
      rec_res_reg <= {WORD_W{1'b0}};
      rec_age_reg <= {WORD_W{1'b0}};
      rec_iters_reg <= {WORD_W{1'b0}};
      rec_degraded_reg <= {WORD_W{1'b0}};
      rec_err_addr_reg <= {`DL_ADDR_W{1'b0}};
      rec_entry_addr_reg <= {`DL_ADDR_W{1'b0}};
      rec_win_base_reg <= {`DL_ADDR_W{1'b0}};
      rec_ring_base_reg <= {`DL_ADDR_W{1'b0}};
      rec_ring_size_reg <= {IW{1'b0}};
      rec_win_limit_reg <= {`DL_ADDR_W{1'b0}};
      rec_drop_reg <= 1'b0;
      wrc_done_reg <= 1'b0;
      wrd_done_reg <= 1'b0;
      early_done_reg <= 1'b0;
      early_error_reg <= 1'b0;
      early_window_reg <= 1'b0;
      retire_reg <= 1'b0;
      retire_failed_reg <= 1'b0;
      err_valid_reg <= 1'b0;
      err_code_reg <= {`DL_CODE_W{1'b0}};
    end else begin
      err_valid_reg <= 1'b0;
      retire_reg <= 1'b0;

      case (state_reg)
        ST_IDLE: begin
          if (cmp_fire) begin
            state_reg <= ST_PREP;
            rec_cell_reg <= cmp_cell;
            rec_job_reg <= cmp_job;
            rec_status_reg <= cmp_status;
            rec_code_reg <= cmp_code;
            rec_flags_reg <= cmp_flags;
            rec_tag_reg <= cmp_tag;
            rec_slot_reg <= cmp_slot;
            rec_res_reg <= cmp_res;
            rec_age_reg <= cmp_age;
            rec_iters_reg <= cmp_iters;
            rec_degraded_reg <= cmp_degraded;
            rec_err_addr_reg <= cmp_err_addr;
            rec_drop_reg <= fail_reg[cmp_cell];
            // The ring registers are locked while the cell is busy, and it
            // stays busy until this record retires, so the copy holds.
            rec_ring_base_reg <= cell_cring_base[cmp_cell*`DL_ADDR_W+:`DL_ADDR_W];
            rec_ring_size_reg <= cell_cring_size[cmp_cell*IW+:IW];
          end
        end

        ST_PREP: begin
          rec_entry_addr_reg <= rec_base + rec_offset;
          // dl_regs locks the window of a busy cell, and the cell stays busy
          // until this record retires, so the copy cannot go stale.
          rec_win_base_reg <= cell_win_base[rec_cell_reg*`DL_ADDR_W+:`DL_ADDR_W];
          rec_win_limit_reg <= cell_win_limit[rec_cell_reg*`DL_ADDR_W+:`DL_ADDR_W];
          wrc_done_reg <= 1'b0;
          wrd_done_reg <= 1'b0;
          early_done_reg <= 1'b0;
          if (rec_drop_reg || fail_reg[rec_cell_reg]) begin
            state_reg <= ST_IDLE;
            retire_reg <= 1'b1;
            retire_failed_reg <= 1'b1;
          end else begin
            state_reg <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          if (wrc_fire) begin
            wrc_done_reg <= 1'b1;
          end
          if (wrd_fire) begin
            wrd_done_reg <= 1'b1;
          end
          if (wrs_early) begin
            early_done_reg   <= 1'b1;
            early_error_reg  <= wrs_error;
            early_window_reg <= wrs_err_window;
          end
          if ((wrc_done_reg || wrc_fire) && (wrd_done_reg || wrd_fire)) begin
            state_reg <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (write_good) begin
            state_reg <= ST_IDLE;
            retire_reg <= 1'b1;
            retire_failed_reg <= 1'b0;
          end else if (write_bad) begin
            state_reg <= ST_IDLE;
            retire_reg <= 1'b1;
            retire_failed_reg <= 1'b1;
            err_valid_reg <= 1'b1;
            err_code_reg <= response_window ? ERR_CRING_WINDOW : ERR_CRING_WRITE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Coalescing, where the timer fires before a new record counts afresh
  wire [IW-1:0] rec_index_mask = {rec_size[IW-2:0], 1'b0} - {{(IW - 1) {1'b0}}, 1'b1};
  reg [COUNT_W-1:0] pending_next[0:NCELLS-1];
  reg [TIMER_W-1:0] pending_age_next[0:NCELLS-1];
  reg [NCELLS-1:0] irq_fire;
  reg [NCELLS-1:0] timer_fire;
  reg [COUNT_W:0] pending_base;

  always @(*) begin
    pending_base = {(COUNT_W + 1) {1'b0}};
    for (n = 0; n < NCELLS; n = n + 1) begin
      timer_fire[n] = pending_reg[n] != {COUNT_W{1'b0}} &&
          cell_coalesce[n*CO_W+COUNT_W+:TIMER_W] != {TIMER_W{1'b0}} &&
          {1'b0, pending_age_reg[n]} + 1'b1 >= {1'b0, cell_coalesce[n*CO_W+COUNT_W+:TIMER_W]};
      pending_base = timer_fire[n] ? {(COUNT_W + 1) {1'b0}} : {1'b0, pending_reg[n]};
      irq_fire[n] = timer_fire[n];
      pending_next[n] = pending_base[COUNT_W-1:0];
      pending_age_next[n] = timer_fire[n] ? {TIMER_W{1'b0}} : pending_age_reg[n];
      if (pending_base != {(COUNT_W + 1) {1'b0}} && pending_age_reg[n] != {TIMER_W{1'b1}}) begin
        pending_age_next[n] = pending_age_reg[n] + 1'b1;
      end

      if (good_cell[n]) begin
        if (pending_base + 1'b1 >= {1'b0, cell_coalesce[n*CO_W+:COUNT_W]}) begin
          irq_fire[n] = 1'b1;
          pending_next[n] = {COUNT_W{1'b0}};
          pending_age_next[n] = {TIMER_W{1'b0}};
        end else begin
          pending_next[n] = pending_base[COUNT_W-1:0] + 1'b1;
          if (pending_base == {(COUNT_W + 1) {1'b0}}) begin
            pending_age_next[n] = {TIMER_W{1'b0}};
          end
        end
      end
    end
  end

  // Ring index, failure state, coalescing and counters
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < NCELLS; n = n + 1) begin
        cring_prod_reg[n] <= {IW{1'b0}};
        pending_reg[n] <= {COUNT_W{1'b0}};
        pending_age_reg[n] <= {TIMER_W{1'b0}};
        cnt_iters_reg[n] <= {`DL_COUNTER_W{1'b0}};
        cnt_degraded_reg[n] <= {`DL_COUNTER_W{1'b0}};
        cnt_jobs_reg[n] <= {`DL_COUNTER_W{1'b0}};
      end
      fail_reg <= {NCELLS{1'b0}};
      halted_prev_reg <= {NCELLS{1'b0}};
      irq_set_reg <= {NCELLS{1'b0}};
    end else begin
      halted_prev_reg <= cell_halted;
      irq_set_reg <= {NCELLS{1'b0}};

      for (n = 0; n < NCELLS; n = n + 1) begin
        pending_reg[n] <= pending_next[n];
        pending_age_reg[n] <= pending_age_next[n];
        irq_set_reg[n] <= irq_fire[n];

        // A record counted by CRING_PROD
        if (good_cell[n]) begin
          cring_prod_reg[n] <= (cring_prod_reg[n] + {{(IW - 1) {1'b0}}, 1'b1}) & rec_index_mask;
          cnt_jobs_reg[n]   <= cnt_jobs_reg[n] + 1'b1;
        end

        if (cell_cring_clear[n]) begin
          cring_prod_reg[n] <= {IW{1'b0}};
        end

        // Drop records from a failed ring write until the halt is cleared
        if (bad_cell[n]) begin
          fail_reg[n] <= 1'b1;
        end else if (halted_prev_reg[n] && !cell_halted[n]) begin
          fail_reg[n] <= 1'b0;
        end

        if (racc_cell_hit[n]) begin
          cnt_iters_reg[n] <= cnt_iters_reg[n] + {{(`DL_COUNTER_W - `DL_ITERS_W) {1'b0}}, racc_iters};
          cnt_degraded_reg[n] <= cnt_degraded_reg[n] + {{(`DL_COUNTER_W - 1) {1'b0}}, racc_degraded};
        end
      end
    end
  end

  // Write command and data
  assign cmp_ready = state_reg == ST_IDLE;
  assign wrc_valid = state_reg == ST_ISSUE && !wrc_done_reg;
  assign wrc_addr = {rec_entry_addr_reg[`DL_ADDR_W-1:`DL_BEAT_SHIFT], {`DL_BEAT_SHIFT{1'b0}}};
  assign wrc_beats = {{(`DL_BEATS_W - 1) {1'b0}}, 1'b1};
  assign wrc_job = rec_job_reg;
  assign wrc_cell = rec_cell_reg;
  assign wrc_win_base = rec_win_base_reg;
  assign wrc_win_limit = rec_win_limit_reg;
  assign wrd_valid = state_reg == ST_ISSUE && !wrd_done_reg;
  assign wrd_data = upper_half ? {record, {REC_W{1'b0}}} : {{REC_W{1'b0}}, record};
  assign wrd_strb = upper_half ? {{REC_BYTES{1'b1}}, {REC_BYTES{1'b0}}} : {{REC_BYTES{1'b0}}, {REC_BYTES{1'b1}}};

  assign retire_valid = retire_reg;
  assign retire_cell = rec_cell_reg;
  assign retire_failed = retire_failed_reg;
  assign irq_cmpl_set = irq_set_reg;
  assign cmpl_err_valid = err_valid_reg;
  assign cmpl_err_cell = rec_cell_reg;
  assign cmpl_err_code = err_code_reg;
  assign cmpl_err_addr = rec_entry_addr_reg;
  assign cmpl_idle = state_reg == ST_IDLE;

  genvar c;
  generate
    for (c = 0; c < NCELLS; c = c + 1) begin : g_cell_out
      assign cell_cring_prod[c*IW+:IW] = cring_prod_reg[c];
      assign cell_cnt_iters[c*`DL_COUNTER_W+:`DL_COUNTER_W] = cnt_iters_reg[c];
      assign cell_cnt_degraded[c*`DL_COUNTER_W+:`DL_COUNTER_W] = cnt_degraded_reg[c];
      assign cell_cnt_jobs[c*`DL_COUNTER_W+:`DL_COUNTER_W] = cnt_jobs_reg[c];
    end
  endgenerate

  // The DMA reports the failing beat, and we report the entry itself
  wire unused_wrs = ^{wrs_job, wrs_err_addr};

endmodule
