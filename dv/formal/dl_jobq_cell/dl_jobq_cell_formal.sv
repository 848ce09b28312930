// Formal wrapper of dl_jobq_cell: one completion per descriptor taken, in ring order
`include "dl_defs.vh"

module dl_jobq_cell_formal (
    input logic clk,
    input logic [`DL_CELL_W-1:0] cell_index,
    input logic [`DL_COUNTER_W-1:0] now,
    input logic global_enable,
    input logic enable,
    input logic abort_on_deadline,
    input logic abort_start,
    input logic doorbell,
    input logic dring_clear,
    input logic halted,
    input logic [`DL_DEADLINE_W-1:0] deadline_default,
    input logic [`DL_ADDR_W-1:0] dring_base,
    input logic [`DL_RING_IDX_W-1:0] dring_size,
    input logic [`DL_RING_IDX_W-1:0] dring_prod,
    input logic [`DL_RING_IDX_W-1:0] cring_size,
    input logic [`DL_RING_IDX_W-1:0] cring_cons,
    input logic [`DL_RING_IDX_W-1:0] cring_prod,
    input logic rq_grant,
    input logic rdd_valid,
    input logic [`DL_DEST_W-1:0] rdd_dest,
    input logic [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    input logic [`DL_BEATS_W-1:0] rdd_beat,
    input logic [`DL_DATA_W-1:0] rdd_data,
    input logic rds_valid,
    input logic [`DL_JOB_W-1:0] rds_job,
    input logic [`DL_DEST_W-1:0] rds_dest,
    input logic [`DL_DEST_INDEX_W-1:0] rds_dest_index,
    input logic rds_error,
    input logic [`DL_ADDR_W-1:0] rds_err_addr,
    input logic rds_err_window,
    input logic chk_done,
    input logic [`DL_STATUS_W-1:0] chk_status,
    input logic [`DL_CODE_W-1:0] chk_code,
    input logic [`DL_ADDR_W-1:0] chk_err_addr,
    input logic [`DL_TILE_KIB_W-1:0] chk_tile_kib,
    input logic [`DL_BEATS_W-1:0] chk_tile_beats,
    input logic [`DL_H_BEATS_W-1:0] chk_h_beats,
    input logic [`DL_BLOCK_KIB_W-1:0] chk_block_kib,
    input logic [`DL_PRB_W-1:0] chk_nblocks,
    input logic [`DL_TILE_LLR_BYTES_W-1:0] chk_tile_llr_bytes,
    input logic chk_mode,
    input logic turn_taken,
    input logic tile_taken,
    input logic tile_slot,
    input logic blk_taken,
    input logic blk_slot,
    input logic blk_done,
    input logic blk_done_slot,
    input logic [`DL_CELL_SLOTS-1:0] job_held,
    input logic turn_done_valid,
    input logic [`DL_JOB_W-1:0] turn_done_job,
    input logic turn_done_error,
    input logic [`DL_ADDR_W-1:0] turn_done_err_addr,
    input logic turn_done_err_window,
    input logic [`DL_TURN_RES_W-1:0] turn_done_res,
    input logic hdone_valid,
    input logic [`DL_HENTRY_W-1:0] hdone_hentry,
    input logic [`DL_CELL_SLOTS-1:0] kill_ack,
    input logic cmp_ack,
    input logic retire_valid,
    input logic retire_failed,
    input logic err_ack,
    input logic chan_singular_valid,
    input logic [`DL_JOB_W-1:0] chan_singular_job,
    input logic cmp_missed,
    input logic racc_valid,
    input logic [`DL_JOB_W-1:0] racc_job,
    input logic [`DL_ITERS_W-1:0] racc_iters,
    input logic racc_degraded
);

  localparam int IW = `DL_RING_IDX_W;

  logic rst_n;
  logic [`DL_RING_IDX_W-1:0] dring_cons;
  logic busy;
  logic aborting;
  logic dlmiss;
  logic rq_valid;
  logic rq_urgent;
  logic [`DL_DEST_W-1:0] rq_dest;
  logic [`DL_ADDR_W-1:0] rq_addr;
  logic [`DL_BEATS_W-1:0] rq_beats;
  logic [`DL_JOB_W-1:0] rq_job;
  logic chk_req;
  logic [`DL_DATA_W-1:0] desc;
  logic turn_req;
  logic turn_urgent;
  logic [`DL_JOB_W-1:0] turn_job;
  logic [`DL_PRB_W-1:0] turn_prb0;
  logic [`DL_TURN_TILES_W-1:0] turn_ntiles;
  logic [`DL_PRB_W-1:0] turn_block0;
  logic [`DL_TURN_TILES_W-1:0] turn_nblocks;
  logic [`DL_LLR_BYTES_W-1:0] turn_llr_bytes;
  logic [`DL_ADDR_W-1:0] turn_iq_addr;
  logic [`DL_TILE_STRIDE_W-1:0] turn_tile_stride;
  logic [`DL_BEATS_W-1:0] turn_tile_beats;
  logic [`DL_CHBLK_W-1:0] turn_chblk;
  logic [`DL_PRB_W-1:0] job_prb_count;
  logic [`DL_LAYERS_W-1:0] job_layers;
  logic [`DL_STREAMS_W-1:0] job_streams;
  logic [`DL_SYMBOLS_W-1:0] job_symbols;
  logic [`DL_QM_VEC_W-1:0] job_qm;
  logic [`DL_LAYER_MASK_W-1:0] job_tp;
  logic job_mode;
  logic [`DL_CAP_W-1:0] job_cap;
  logic [`DL_BUDGET_W-1:0] job_budget;
  logic [`DL_ADDR_W-1:0] job_llr_addr;
  logic [`DL_STRIDE_W-1:0] job_llr_stride;
  logic [`DL_ADDR_W-1:0] job_sinr_addr;
  logic blk_ready;
  logic [`DL_PRB_W-1:0] blk_block;
  logic [`DL_NOISE_W-1:0] blk_noise;
  logic [`DL_CELL_SLOTS-1:0] job_killed;
  logic h_fill_entry;
  logic h_use_entry;
  logic [`DL_CELL_SLOTS-1:0] kill_req;
  logic cmp_req;
  logic [`DL_JOB_W-1:0] cmp_job;
  logic [`DL_STATUS_W-1:0] cmp_status;
  logic [`DL_CODE_W-1:0] cmp_code;
  logic [`DL_FLAGS_W-1:0] cmp_flags;
  logic [`DL_REC_TAG_W-1:0] cmp_tag;
  logic [`DL_REC_SLOT_W-1:0] cmp_slot;
  logic [`DL_REC_WORD_W-1:0] cmp_res;
  logic [`DL_REC_WORD_W-1:0] cmp_iters;
  logic [`DL_REC_WORD_W-1:0] cmp_degraded;
  logic [`DL_COUNTER_W-1:0] cmp_age;
  logic [`DL_DEADLINE_W-1:0] cmp_deadline;
  logic [`DL_ADDR_W-1:0] cmp_err_addr;
  logic err_req;
  logic [`DL_CODE_W-1:0] err_code;
  logic [`DL_ADDR_W-1:0] err_addr;
  logic in_flight;

  dl_jobq_cell u_cell (
      .clk(clk),
      .rst_n(rst_n),
      .cell_index(cell_index),
      .now(now),
      .global_enable(global_enable),
      .enable(enable),
      .abort_on_deadline(abort_on_deadline),
      .abort_start(abort_start),
      .doorbell(doorbell),
      .dring_clear(dring_clear),
      .halted(halted),
      .deadline_default(deadline_default),
      .dring_base(dring_base),
      .dring_size(dring_size),
      .dring_prod(dring_prod),
      .cring_size(cring_size),
      .cring_cons(cring_cons),
      .cring_prod(cring_prod),
      .dring_cons(dring_cons),
      .busy(busy),
      .aborting(aborting),
      .dlmiss(dlmiss),
      .rq_valid(rq_valid),
      .rq_urgent(rq_urgent),
      .rq_dest(rq_dest),
      .rq_addr(rq_addr),
      .rq_beats(rq_beats),
      .rq_job(rq_job),
      .rq_grant(rq_grant),
      .rdd_valid(rdd_valid),
      .rdd_dest(rdd_dest),
      .rdd_dest_index(rdd_dest_index),
      .rdd_beat(rdd_beat),
      .rdd_data(rdd_data),
      .rds_valid(rds_valid),
      .rds_job(rds_job),
      .rds_dest(rds_dest),
      .rds_dest_index(rds_dest_index),
      .rds_error(rds_error),
      .rds_err_addr(rds_err_addr),
      .rds_err_window(rds_err_window),
      .chk_req(chk_req),
      .desc(desc),
      .chk_done(chk_done),
      .chk_status(chk_status),
      .chk_ok(chk_status == `DL_ST_OK),
      .chk_code(chk_code),
      .chk_err_addr(chk_err_addr),
      .chk_tile_kib(chk_tile_kib),
      .chk_tile_beats(chk_tile_beats),
      .chk_h_beats(chk_h_beats),
      .chk_block_kib(chk_block_kib),
      .chk_nblocks(chk_nblocks),
      .chk_tile_llr_bytes(chk_tile_llr_bytes),
      .chk_mode(chk_mode),
      .turn_req(turn_req),
      .turn_urgent(turn_urgent),
      .turn_job(turn_job),
      .turn_prb0(turn_prb0),
      .turn_ntiles(turn_ntiles),
      .turn_block0(turn_block0),
      .turn_nblocks(turn_nblocks),
      .turn_llr_bytes(turn_llr_bytes),
      .turn_iq_addr(turn_iq_addr),
      .turn_tile_stride(turn_tile_stride),
      .turn_tile_beats(turn_tile_beats),
      .turn_chblk(turn_chblk),
      .job_prb_count(job_prb_count),
      .job_layers(job_layers),
      .job_streams(job_streams),
      .job_symbols(job_symbols),
      .job_qm(job_qm),
      .job_tp(job_tp),
      .job_mode(job_mode),
      .job_cap(job_cap),
      .job_budget(job_budget),
      .job_llr_addr(job_llr_addr),
      .job_llr_stride(job_llr_stride),
      .job_sinr_addr(job_sinr_addr),
      .turn_taken(turn_taken),
      .tile_taken(tile_taken),
      .tile_slot(tile_slot),
      .blk_ready(blk_ready),
      .blk_block(blk_block),
      .blk_noise(blk_noise),
      .blk_taken(blk_taken),
      .blk_slot(blk_slot),
      .blk_done(blk_done),
      .blk_done_slot(blk_done_slot),
      .job_killed(job_killed),
      .job_held(job_held),
      .turn_done_valid(turn_done_valid),
      .turn_done_job(turn_done_job),
      .turn_done_error(turn_done_error),
      .turn_done_err_addr(turn_done_err_addr),
      .turn_done_err_window(turn_done_err_window),
      .turn_done_res(turn_done_res),
      .hdone_valid(hdone_valid),
      .hdone_hentry(hdone_hentry),
      .h_fill_entry(h_fill_entry),
      .h_use_entry(h_use_entry),
      .kill_req(kill_req),
      .kill_ack(kill_ack),
      .cmp_req(cmp_req),
      .cmp_job(cmp_job),
      .cmp_status(cmp_status),
      .cmp_code(cmp_code),
      .cmp_flags(cmp_flags),
      .cmp_tag(cmp_tag),
      .cmp_slot(cmp_slot),
      .cmp_res(cmp_res),
      .cmp_iters(cmp_iters),
      .cmp_degraded(cmp_degraded),
      .cmp_age(cmp_age),
      .cmp_deadline(cmp_deadline),
      .cmp_err_addr(cmp_err_addr),
      .cmp_ack(cmp_ack),
      .cmp_missed(cmp_missed),
      .retire_valid(retire_valid),
      .retire_failed(retire_failed),
      .err_req(err_req),
      .err_code(err_code),
      .err_addr(err_addr),
      .err_ack(err_ack),
      .in_flight(in_flight),
      .chan_singular_valid(chan_singular_valid),
      .chan_singular_job(chan_singular_job),
      .racc_valid(racc_valid),
      .racc_job(racc_job),
      .racc_iters(racc_iters),
      .racc_degraded(racc_degraded)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  assign rst_n = !first_reg;

  // Shadow of the two job slots: a descriptor fetch outstanding, and a
  // completion owed from the fetch until the record moves into the cell's
  // edge register. A fetch counts from the cycle it moves into the edge
  // register too.
  logic [1:0] fetch_out;
  logic [1:0] owed;
  logic older;
  logic [IW:0] retires_owed;

  wire grant = u_cell.grant_fetch;
  wire grant_slot = u_cell.free_slot;
  // The cell registers the read status at its edge, and the shadow follows
  // the registered copy
  wire status_valid = u_cell.rds_valid_reg;
  wire [`DL_JOB_W-1:0] status_job = u_cell.rds_job_reg;
  wire [`DL_DEST_W-1:0] status_dest = u_cell.rds_dest_reg;
  wire status_error = u_cell.rds_error_reg;
  wire desc_status = status_valid && status_dest == `DL_RD_DESC && status_job[`DL_JOB_W-1:1] == cell_index;
  wire ring_error = desc_status && status_error && !(aborting || abort_start);
  wire dropped = retire_valid && retire_failed;
  wire taken = u_cell.cmp_load;
  wire taken_slot = u_cell.cmp_slot_sel;
  wire acked = cmp_req && cmp_ack;
  wire unread = taken && owed == 2'b00;

  logic [1:0] owed_next;
  logic older_next;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      owed_next[s] = owed[s] && !dropped && !(ring_error && status_job[0] == s) &&
          !(taken && taken_slot == s);
      if (grant && grant_slot == s) owed_next[s] = 1'b1;
    end
    if (grant && !owed_next[!grant_slot]) older_next = grant_slot;
    else if (!owed_next[older]) older_next = !older;
    else older_next = older;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_out <= '0;
      owed <= '0;
      older <= 1'b0;
      retires_owed <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (grant && grant_slot == s) fetch_out[s] <= 1'b1;
        else if (desc_status && status_job[0] == s) fetch_out[s] <= 1'b0;
      end
      owed <= owed_next;
      older <= older_next;
      retires_owed <= retires_owed + (IW + 1)'(acked) - (IW + 1)'(retire_valid);
    end
  end

  // Neighbours: handshakes as dl_jobq and dl_dma follow them, a descriptor
  // status only for a fetch in flight, a retire only for a completion taken,
  // and the ring cleared only while the cell is idle
  // The cell's index is fixed for the run
  logic [`DL_CELL_W-1:0] cell_index_reg;

  always_ff @(posedge clk) cell_index_reg <= cell_index;

  always_comb begin
    if (!first_reg) begin
      assume (cell_index == cell_index_reg);
      assume (!rq_grant || rq_valid);
      assume (!cmp_ack || cmp_req);
      assume (!err_ack || err_req);
      assume ((kill_ack & ~kill_req) == 2'b00);
      assume (!desc_status || fetch_out[status_job[0]]);
      assume (!retire_valid || retires_owed != 0);
      assume (!dring_clear || !busy);
    end
  end

  // A slot takes a new descriptor only once the last one's completion has
  // left or been dropped
  a_fetch_free :
  assert property (@(posedge clk) first_reg || !grant || !owed[grant_slot]);

  // Every completion of a fetched descriptor is owed, and the older one leaves first
  a_cmp_owed :
  assert property (@(posedge clk) first_reg || !taken || unread ||
      (owed[taken_slot] && (taken_slot == older || !owed[older])));

  // A completion for an unread entry comes only in an abort, with both slots empty
  a_unread_abort :
  assert property (@(posedge clk) first_reg || !unread || (aborting && !in_flight));

  // Nothing is owed once both slots are free, so no completion is lost
  a_idle_settled :
  assert property (@(posedge clk) first_reg || in_flight || (owed == 2'b00 && fetch_out == 2'b00));

  // The read request and the completion record at the cell's edge hold,
  // fields and all, until the arbiter takes them. A record's flags can gain
  // its miss bit meanwhile, which the bound checker follows.
  logic rq_hold_last;
  logic cmp_hold_last;
  logic [`DL_DEST_W+`DL_ADDR_W+`DL_BEATS_W+`DL_JOB_W+1:0] rq_fields_last;
  logic [`DL_JOB_W+`DL_STATUS_W+`DL_CODE_W+`DL_REC_TAG_W+`DL_REC_SLOT_W+3*`DL_REC_WORD_W+`DL_ADDR_W-1:0] cmp_fields_last;
  wire [$bits(rq_fields_last)-1:0] rq_fields = {rq_urgent, rq_dest, rq_addr, rq_beats, rq_job, h_fill_entry};
  wire [$bits(cmp_fields_last)-1:0] cmp_fields = {
    cmp_job, cmp_status, cmp_code, cmp_tag, cmp_slot, cmp_res, cmp_iters, cmp_degraded, cmp_err_addr
  };

  always_ff @(posedge clk) begin
    rq_hold_last <= !first_reg && rq_valid && !rq_grant;
    cmp_hold_last <= !first_reg && cmp_req && !cmp_ack;
    rq_fields_last <= rq_fields;
    cmp_fields_last <= cmp_fields;
  end

  a_rq_held :
  assert property (@(posedge clk) first_reg || !rq_hold_last || (rq_valid && rq_fields == rq_fields_last));

  a_cmp_held :
  assert property (@(posedge clk) first_reg || !cmp_hold_last || (cmp_req && cmp_fields == cmp_fields_last));

  // Helper invariants for the induction, on the cell's own state
  logic [2:0] state[2];
  logic [1:0] no_completion;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      state[s] = u_cell.slot_state[s];
      no_completion[s] = u_cell.slot_no_completion[s];
    end
  end

  h_owed_0 :
  assert property (@(posedge clk) first_reg ||
      (owed[0] == (state[0] != 3'd0 && !no_completion[0]) && fetch_out[0] == (state[0] == 3'd1) &&
       state[0] <= 3'd5));
  h_owed_1 :
  assert property (@(posedge clk) first_reg ||
      (owed[1] == (state[1] != 3'd0 && !no_completion[1]) && fetch_out[1] == (state[1] == 3'd1) &&
       state[1] <= 3'd5));

  wire [1:0] busy_slots = {state[1] != 3'd0, state[0] != 3'd0};
  wire older_reg = u_cell.older_reg;

  h_older :
  assert property (@(posedge clk) first_reg || owed != 2'b11 || older == older_reg);
  h_older_alone :
  assert property (@(posedge clk) first_reg || busy_slots == 2'b11 || busy_slots == 2'b00 ||
      busy_slots[older_reg]);
  h_older_admitted :
  assert property (@(posedge clk) first_reg || busy_slots != 2'b11 ||
      !(state[older_reg] >= 3'd1 && state[older_reg] <= 3'd3));

endmodule
