// Bound assertions of dl_jobq: stream handshakes, ring order, reservations and turn picks
`include "dl_defs.vh"
`ifndef DL_RING_IDX_W
`define DL_RING_IDX_W 11
`endif

module dl_jobq_checker (
    input logic clk,
    input logic rst_n,
    input logic [`DL_NJOBS-1:0] job_killed,

    input logic rdc_valid,
    input logic rdc_ready,
    input logic [`DL_ADDR_W-1:0] rdc_addr,
    input logic [`DL_BEATS_W-1:0] rdc_beats,
    input logic [`DL_DEST_W-1:0] rdc_dest,
    input logic [`DL_DEST_INDEX_W-1:0] rdc_dest_index,
    input logic [`DL_JOB_W-1:0] rdc_job,
    input logic rdc_urgent,
    input logic [`DL_CELL_W-1:0] rdc_cell,
    input logic [`DL_ADDR_W-1:0] rdc_win_base,
    input logic [`DL_ADDR_W-1:0] rdc_win_limit,
    input logic [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_base,
    input logic [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_limit,

    input logic turn_valid,
    input logic turn_ready,
    input logic [`DL_JOB_W-1:0] turn_job,
    input logic [`DL_TURN_TILES_W-1:0] turn_ntiles,
    input logic [`DL_PRB_W-1:0] turn_prb0,
    input logic [`DL_PRB_W-1:0] turn_block0,
    input logic [`DL_TURN_TILES_W-1:0] turn_nblocks,
    input logic [`DL_LLR_BYTES_W-1:0] turn_llr_bytes,
    input logic [`DL_CELL_W-1:0] turn_cell,
    input logic [`DL_ADDR_W-1:0] turn_win_base,
    input logic [`DL_ADDR_W-1:0] turn_win_limit,

    input logic tile_valid,
    input logic tile_ready,
    input logic [`DL_JOB_W-1:0] tile_job,
    input logic [`DL_ADDR_W-1:0] tile_iq_addr,
    input logic [`DL_BEATS_W-1:0] tile_beats,
    input logic tile_first_of_block,
    input logic tile_last_of_block,

    input logic blk_valid,
    input logic blk_ready,
    input logic [`DL_JOB_W-1:0] blk_job,
    input logic [`DL_HENTRY_W-1:0] blk_hentry,
    input logic [`DL_PRB_W-1:0] blk_block,
    input logic [`DL_BLOCK_TILES_W-1:0] blk_ntiles,
    input logic [`DL_NOISE_W-1:0] blk_noise,
    input logic blk_done_valid,
    input logic [`DL_JOB_W-1:0] blk_done_job,

    input logic cmp_valid,
    input logic cmp_ready,
    input logic [`DL_JOB_W-1:0] cmp_job,
    input logic [`DL_CELL_W-1:0] cmp_cell,
    input logic [`DL_STATUS_W-1:0] cmp_status,
    input logic [`DL_CODE_W-1:0] cmp_code,
    input logic [`DL_REC_TAG_W-1:0] cmp_tag,
    input logic [`DL_REC_WORD_W-1:0] cmp_res,
    input logic [`DL_REC_WORD_W-1:0] cmp_iters,
    input logic [`DL_REC_WORD_W-1:0] cmp_degraded,
    input logic [`DL_FLAGS_W-1:0] cmp_flags,
    input logic [`DL_COUNTER_W-1:0] cmp_age,
    input logic [`DL_DEADLINE_W-1:0] cmp_deadline,

    input logic [`DL_NCELLS-1:0] cell_turn_req,
    input logic [`DL_NCELLS-1:0] cell_turn_urgent,
    input logic seq_idle,
    input logic turn_pick,
    input logic [`DL_CELL_W-1:0] turn_pick_cell,

    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job
);

  // A channel block spans at most four PRBs
  localparam int MAX_BLOCK_TILES = 4;

  // Read commands are never withdrawn
  a_rdc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdc_valid && !rdc_ready |=> rdc_valid &&
        $stable(
      {rdc_addr, rdc_beats, rdc_dest, rdc_dest_index, rdc_job, rdc_urgent}
  ));

  a_rdc_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdc_valid |-> rdc_beats != '0 && rdc_addr[`DL_BEAT_SHIFT-1:0] == '0);

  // Admission streams hold until taken, unless the job is killed meanwhile
  a_turn_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_valid && !turn_ready |=> (turn_valid &&
        $stable(
      {turn_job, turn_ntiles, turn_prb0, turn_block0, turn_nblocks, turn_llr_bytes}
  )) || job_killed[turn_job]);

  a_turn_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_valid |-> turn_ntiles >= 1 && turn_ntiles <= `DL_TURN_TILES && turn_nblocks >= 1 &&
        turn_nblocks <= turn_ntiles);

  a_tile_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tile_valid && !tile_ready |=> (tile_valid &&
        $stable(
      {tile_job, tile_iq_addr, tile_beats, tile_first_of_block, tile_last_of_block}
  )) || job_killed[tile_job]);

  a_blk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_valid && !blk_ready |=> (blk_valid &&
        $stable(
      {blk_job, blk_hentry, blk_block, blk_ntiles, blk_noise}
  )) || job_killed[$past(
      blk_job
  )]);

  a_blk_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_valid |-> blk_hentry == blk_job[`DL_JOB_W-1:1] && blk_ntiles >= 1 &&
        blk_ntiles <= MAX_BLOCK_TILES);

  // Nothing of a killed job is offered after its kill
  a_no_turn_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
    kill_valid |-> !(turn_valid && turn_job == kill_job) && !(tile_valid && tile_job == kill_job)
        && !(blk_valid && blk_job == kill_job));

  // Blocks that dl_chan has started and not yet committed, per job number
  int chan_blocks[`DL_NJOBS];

  wire blk_fire = blk_valid && blk_ready;
  wire desc_fire = rdc_valid && rdc_ready && rdc_dest == `DL_RD_DESC;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < `DL_NJOBS; j++) chan_blocks[j] <= 0;
    end else begin
      for (int j = 0; j < `DL_NJOBS; j++)
        chan_blocks[j] <= chan_blocks[j] + int'(blk_fire && blk_job == j) -
            int'(blk_done_valid && blk_done_job == j);
    end
  end

  // Every commit belongs to a block that dl_chan started
  a_blk_done_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_done_valid |-> chan_blocks[blk_done_job] > 0);

  // A job number takes a new descriptor only once dl_chan has committed every
  // block of its last job, so that a record of a killed job's block can never
  // be taken for the next job
  a_fetch_after_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_fire |-> chan_blocks[rdc_job] == 0);

  // Completions hold until dl_cmpl takes them, and age on meanwhile. A record
  // that waits once its age has reached its deadline carries the miss flag.
  a_cmp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && !cmp_ready |=> cmp_valid &&
        $stable(
      {cmp_job, cmp_cell, cmp_status, cmp_code, cmp_tag, cmp_res, cmp_iters, cmp_degraded}
  ));

  a_cmp_wait_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && !cmp_ready |=> (cmp_flags | 1) == ($past(cmp_flags) | 1) && cmp_flags[0] >= $past(cmp_flags[0]));

  a_cmp_wait_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && !cmp_ready && cmp_age != '1 |=> cmp_age == $past(cmp_age) + 1'b1);

  a_cmp_wait_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && !cmp_ready && cmp_deadline != 0 && cmp_age >= cmp_deadline |=> cmp_flags[0]);

  // A record that still holds its deadline has not missed it and is taken by then
  a_cmp_taken_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid && cmp_ready && cmp_deadline != 0 |-> cmp_age <= cmp_deadline && !cmp_flags[0]);

  a_cmp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_valid |-> (cmp_status == `DL_ST_OK) == (cmp_code == `DL_ERR_NONE) &&
        cmp_status <= `DL_ST_DEADLINE_KILL);

  // An urgent first turn waits for at most eight other turns, and the idle
  // sequencer for at most four cycles per turn, as the dl_jobq_sched proof
  // shows. That proof takes every request as held until its turn is taken,
  // so a request withdrawn by a kill restarts the idle count here.
  logic [`DL_NCELLS-1:0] req_last;
  logic [`DL_NCELLS-1:0] taken_last;
  wire withdrawn = |(req_last & ~taken_last & ~cell_turn_req);

  always_ff @(posedge clk) begin
    req_last <= rst_n ? cell_turn_req : '0;
    taken_last <= turn_pick ? (`DL_NCELLS'(1) << turn_pick_cell) : '0;
  end

  for (genvar c = 0; c < `DL_NCELLS; c++) begin : g_urgent
    wire waiting = cell_turn_req[c] && cell_turn_urgent[c];
    int passed;
    int idle_waited;

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || (turn_pick && turn_pick_cell == c)) begin
        passed <= 0;
        idle_waited <= 0;
      end else begin
        if (turn_pick) passed <= passed + 1;
        if (withdrawn) idle_waited <= 0;
        else if (seq_idle && !turn_pick) idle_waited <= idle_waited + 1;
      end
    end

    a_urgent_passed :
    assert property (@(posedge clk) disable iff (!rst_n) passed <= `DL_NCELLS);
    a_urgent_idle :
    assert property (@(posedge clk) disable iff (!rst_n) idle_waited <= 4 * (`DL_NCELLS + 1));
  end


  // The read and turn windows are copies taken at the pick, and must match
  // the cell's window registers while the command or turn is offered
  a_rdc_win_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdc_valid |-> rdc_win_base == cell_win_base[rdc_cell*`DL_ADDR_W+:`DL_ADDR_W] &&
      rdc_win_limit == cell_win_limit[rdc_cell*`DL_ADDR_W+:`DL_ADDR_W]);

  a_turn_win_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_valid |-> turn_win_base == cell_win_base[turn_cell*`DL_ADDR_W+:`DL_ADDR_W] &&
      turn_win_limit == cell_win_limit[turn_cell*`DL_ADDR_W+:`DL_ADDR_W]);

endmodule

module dl_jobq_cell_checker #(
    parameter int IW = 11,
    parameter int RQ_FIELDS_W = 2 + `DL_DEST_W + `DL_ADDR_W + `DL_BEATS_W + `DL_JOB_W,
    parameter int CMP_FIELDS_W = `DL_JOB_W + `DL_STATUS_W + `DL_CODE_W + `DL_REC_TAG_W + `DL_REC_SLOT_W +
        3 * `DL_REC_WORD_W + `DL_ADDR_W,
    parameter int TURN_FIELDS_W = 1 + 2 * `DL_TURN_TILES_W + `DL_PRB_W + `DL_LLR_BYTES_W
) (
    input logic clk,
    input logic rst_n,
    input logic [`DL_CELL_W-1:0] cell_index,
    input logic rq_valid,
    input logic rq_grant,
    input logic [RQ_FIELDS_W-1:0] rq_fields,
    input logic rds_valid,
    input logic [1:0] rds_dest,
    input logic [`DL_JOB_W-1:0] rds_job,
    input logic rds_error,
    input logic aborting,
    input logic abort_start,
    input logic retire_valid,
    input logic retire_failed,
    input logic cmp_req,
    input logic cmp_ack,
    input logic [CMP_FIELDS_W-1:0] cmp_fields,
    input logic [`DL_COUNTER_W-1:0] cmp_age,
    input logic [`DL_FLAGS_W-1:0] cmp_flags,
    input logic [`DL_DEADLINE_W-1:0] cmp_deadline,
    input logic racc_valid,
    input logic [`DL_JOB_W-1:0] racc_job,
    input logic [5:0] slot_states,
    input logic chk_req,
    input logic chk_now,
    input logic turn_req,
    input logic [TURN_FIELDS_W-1:0] turn_fields,
    input logic [TURN_FIELDS_W-1:0] turn_fields_now,
    input logic turn_now,
    input logic blk_ready,
    input logic [`DL_NOISE_W-1:0] blk_noise,
    input logic blk_ready_now,
    input logic [`DL_NOISE_W-1:0] blk_noise_now,
    input logic [1:0] job_killed,
    input logic admit_slot,
    input logic in_flight,
    input logic dring_clear,
    input logic [IW-1:0] dring_size,
    input logic [IW-1:0] cring_size,
    input logic [IW-1:0] cons_reg,
    input logic [IW-1:0] posted,
    input logic [IW-1:0] cring_prod,
    input logic [IW-1:0] cring_cons,
    input logic [IW-1:0] reserved_count,
    input logic can_reserve,
    input logic grant_fetch,
    input logic free_slot,
    input logic cmp_take,
    input logic slot_ready,
    input logic cmp_slot_sel,
    input logic drop0,
    input logic drop1,
    input logic aborting_reg,
    input logic [IW-1:0] abort_index_reg,
    input logic abort_fail
);

  // Requests at the cell's edge
  // A read request and a completion record hold, fields and all, until the
  // arbiter takes them. The record ages by one each cycle it waits, and its
  // flags can only gain the miss bit.
  a_rq_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_grant |-> rq_valid);

  a_rq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_valid && !rq_grant |=> rq_valid && $stable(rq_fields));

  a_cmp_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_ack |-> cmp_req);

  a_cmp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_req && !cmp_ack |=> cmp_req && $stable(cmp_fields));

  a_cmp_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_req && !cmp_ack |=> (cmp_flags | 1) == ($past(cmp_flags) | 1) && cmp_flags[0] >= $past(cmp_flags[0]));

  a_cmp_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_req && !cmp_ack && cmp_age != '1 |=> cmp_age == $past(cmp_age) + 1'b1);

  a_cmp_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_req && !cmp_ack && cmp_deadline != 0 && cmp_age >= cmp_deadline |=> cmp_flags[0]);

  a_cmp_acked_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_req && cmp_ack && cmp_deadline != 0 |-> cmp_age <= cmp_deadline && !cmp_flags[0]);

  // Every RE of a job that was not killed leaves the search while the job is
  // admitting or draining, so the counts are whole when the record leaves the
  // slot and none reach the slot's next job
  localparam logic [2:0] JOB_ADMIT = 3'd3;
  localparam logic [2:0] JOB_DRAIN = 3'd4;

  for (genvar s = 0; s < 2; s++) begin : g_racc
    wire [2:0] state = slot_states[3*s+:3];

    a_racc_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      racc_valid && racc_job == {cell_index, 1'(s)} && !job_killed[s] |->
        state == JOB_ADMIT || state == JOB_DRAIN);
  end

  // The registered check, turn and block requests never show a request that
  // the cell no longer holds, nor fields that have moved on
  a_chk_current :
  assert property (@(posedge clk) disable iff (!rst_n) chk_req |-> chk_now);

  a_turn_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_req |-> turn_now && turn_fields == turn_fields_now && !job_killed[admit_slot]);

  a_blk_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    blk_ready |-> blk_ready_now && blk_noise == blk_noise_now && !job_killed[admit_slot]);

  // Shadow of the ring position each job slot took, and of the next record due
  logic [IW-1:0] slot_index [2];
  logic [IW-1:0] next_due;
  logic [IW-1:0] dring_mask;
  assign dring_mask = dring_size | (dring_size - 1'b1);

  // A record not written (failed completion ring) moves the shadow only when
  // it is the one due, because an abort that ends early skips past it.
  logic drop_due;
  assign drop_due = (drop0 && slot_index[0] == next_due) || (drop1 && slot_index[1] == next_due);

  always_ff @(posedge clk) begin
    if (!rst_n || dring_clear) begin
      next_due <= '0;
    end else if (abort_fail) begin
      next_due <= abort_index_reg;
    end else if (cmp_take || drop_due) begin
      next_due <= (next_due + 1'b1) & dring_mask;
    end
    if (grant_fetch) slot_index[free_slot] <= cons_reg;
  end

  // A fetch needs a posted descriptor, no more posted than the ring holds, and
  // a reserved completion entry
  a_fetch_posted :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fetch |-> posted != '0 && posted <= dring_size);

  a_fetch_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fetch |-> can_reserve);

  // Completion ring occupancy as the register map gives it, with the retire
  // pulse counted in its own cycle
  wire [IW-1:0] cring_mask = cring_size | (cring_size - 1'b1);
  wire [IW-1:0] cring_used = (cring_prod + reserved_count - IW'(retire_valid) - cring_cons) & cring_mask;

  a_reservation_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cring_used <= cring_size);

  a_reservation_rule :
  assert property (@(posedge clk) disable iff (!rst_n) can_reserve == (cring_used < cring_size));

  // Records leave in ring order, one per descriptor taken
  a_ring_order_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_take && slot_ready |-> slot_index[cmp_slot_sel] == next_due);

  a_ring_order_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmp_take && !slot_ready |-> cons_reg == next_due && aborting_reg);

  // At most one slot leaves per cycle
  a_one_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(cmp_take && (drop0 || drop1)) && !(drop0 && drop1));

  a_abort_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    aborting_reg |-> ((abort_index_reg - cons_reg) & dring_mask) <= dring_size);

  // Completions owed by each job slot from its fetch until the record moves
  // into the edge register, the fetch fails with a ring error, or a failed
  // record write drops it. The dl_jobq_cell proof proves the same properties.
  logic [1:0] owed;
  logic [1:0] owed_next;
  logic older;
  logic older_next;

  wire fetch = grant_fetch;
  wire desc_status = rds_valid && rds_dest == `DL_RD_DESC && rds_job[`DL_JOB_W-1:1] == cell_index;
  wire ring_error = desc_status && rds_error && !(aborting || abort_start);
  wire taken = cmp_take;
  wire unread = taken && !slot_ready;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      owed_next[s] = owed[s] && !(retire_valid && retire_failed) &&
          !(ring_error && rds_job[0] == 1'(s)) && !(taken && !unread && cmp_slot_sel == 1'(s));
      if (fetch && free_slot == 1'(s)) owed_next[s] = 1'b1;
    end
    if (fetch && !owed_next[!free_slot]) older_next = free_slot;
    else if (!owed_next[older]) older_next = !older;
    else older_next = older;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed  <= '0;
      older <= 1'b0;
    end else begin
      owed  <= owed_next;
      older <= older_next;
    end
  end

  a_fetch_free :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> !owed[free_slot]);

  a_cmp_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken && !unread |-> owed[cmp_slot_sel] && (cmp_slot_sel == older || !owed[older]));

  a_unread_abort :
  assert property (@(posedge clk) disable iff (!rst_n) unread |-> aborting && !in_flight && owed == 2'b00);

  a_idle_settled :
  assert property (@(posedge clk) disable iff (!rst_n) !in_flight |-> owed == 2'b00);

endmodule

module dl_jobq_sched_checker #(
    parameter int DEFICIT_W = 30,
    parameter longint DEFICIT_CAP = 0,
    parameter longint DEFICIT_FLOOR = 0,
    parameter int ACC_W = 20,
    parameter int ROUND_W = 7,
    parameter int CREDIT_W = 23,
    parameter longint LEAD_UNITS = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [`DL_NCELLS-1:0] cell_in_flight,
    input logic [`DL_NCELLS*`DL_WEIGHT_W-1:0] cell_weight,
    input logic [`DL_WEIGHT_W-1:0] weight_reg[`DL_NCELLS],
    input logic [ACC_W-1:0] acc_reg,
    input logic [ROUND_W-1:0] round_weight_reg,
    input logic refill,
    input logic signed [DEFICIT_W+1:0] deficit_sum[`DL_NCELLS],
    input logic t3_valid_reg,
    input logic [`DL_CELL_W-1:0] t3_cell_reg,
    input logic [CREDIT_W-1:0] t3_credit_reg,
    input logic r2_valid_reg,
    input logic [`DL_CELL_W-1:0] r2_cell_reg,
    input logic [CREDIT_W-1:0] r2_credit_reg,
    input logic [`DL_NCELLS-1:0] eligible,
    input logic [`DL_NCELLS-1:0] urgent,
    input logic signed [DEFICIT_W-1:0] deficit_reg[`DL_NCELLS],
    input logic pick_valid,
    input logic [`DL_CELL_W-1:0] pick_cell,
    input logic pick_take,
    input logic [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles
);

  // A tile is charged at most 1,023 cycles
  localparam logic [`DL_COUNTER_W-1:0] MAX_TILE_CYCLES = 1023;

  // The pick register holds the choice made from the state one cycle earlier
  logic signed [DEFICIT_W-1:0] deficit_seen[`DL_NCELLS];
  logic [`DL_NCELLS-1:0] eligible_seen;
  logic [`DL_NCELLS-1:0] urgent_seen;
  logic [`DL_NCELLS-1:0] in_flight_seen;
  logic [`DL_WEIGHT_W-1:0] weight_picked[`DL_NCELLS];
  logic pick_is_largest;

  logic reset_seen;

  always_ff @(posedge clk) begin
    reset_seen <= rst_n;
    deficit_seen  <= deficit_reg;
    eligible_seen <= eligible;
    urgent_seen   <= urgent;
    in_flight_seen <= cell_in_flight;
    weight_picked <= weight_reg;
  end

  // A cell is owed a turn while its credit is not negative. Owed cells go
  // first, ranked by their credit less the lead divided by the weight, and
  // the others by credit.
  longint rank[`DL_NCELLS];
  logic any_owed;

  always_comb begin
    any_owed = 1'b0;
    for (int c = 0; c < `DL_NCELLS; c++) begin
      rank[c] = longint'(deficit_seen[c]);
      if (deficit_seen[c] >= 0) rank[c] -= LEAD_UNITS * 840 / longint'(weight_picked[c]);
      if (eligible_seen[c] && deficit_seen[c] >= 0) any_owed = 1'b1;
    end
    pick_is_largest = eligible_seen[pick_cell];
    if (any_owed && deficit_seen[pick_cell] < 0) pick_is_largest = 1'b0;
    for (int c = 0; c < `DL_NCELLS; c++) begin
      if (eligible_seen[c] && (deficit_seen[c] >= 0) == (deficit_seen[pick_cell] >= 0) &&
          rank[c] > rank[pick_cell])
        pick_is_largest = 1'b0;
    end
  end

  // Urgent first turns of idle cells go ahead of every backlogged cell
  a_urgent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && |urgent_seen |-> urgent_seen[pick_cell]);

  // Otherwise no turn past a requesting cell that ranks higher
  a_pick_largest :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid && !(|urgent_seen) |-> pick_is_largest);

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> pick_valid);

  // Credit balance, as the dl_jobq_sched proof states it: the credits
  // weighted by w plus 840 times the round accumulator, less the charges the
  // accumulator has counted and the credits not yet, stay constant while all
  // cells are in flight, no weight changes and no credit is clamped
  localparam longint LCM = 840;

  longint balance;
  longint balance_seen;
  logic steady;
  logic steady_seen;
  logic [`DL_WEIGHT_W-1:0] weight_seen[`DL_NCELLS];

  always_comb begin
    int weight_total;
    balance = LCM * longint'(acc_reg);
    weight_total = 0;
    steady = cell_in_flight == '1 && round_weight_reg != '0 && acc_reg < (1 << (ACC_W - 1));
    for (int n = 0; n < `DL_NCELLS; n++) begin
      balance += longint'(weight_reg[n]) * longint'(deficit_reg[n]);
      weight_total += int'(weight_reg[n]);
      if (weight_seen[n] != weight_reg[n]) steady = 1'b0;
      if (weight_reg[n] == '0 || weight_reg[n] > `DL_WEIGHT_W'(8)) steady = 1'b0;
      if (refill && cell_weight[n*`DL_WEIGHT_W+:`DL_WEIGHT_W] != weight_reg[n]) steady = 1'b0;
      if (deficit_sum[n] > DEFICIT_CAP || deficit_sum[n] < DEFICIT_FLOOR) steady = 1'b0;
    end
    if (int'(round_weight_reg) != weight_total) steady = 1'b0;
    if (t3_valid_reg) balance -= longint'(weight_reg[t3_cell_reg]) * longint'(t3_credit_reg);
    if (r2_valid_reg) balance -= longint'(weight_reg[r2_cell_reg]) * longint'(r2_credit_reg);
  end

  always_ff @(posedge clk) begin
    weight_seen  <= weight_reg;
    balance_seen <= balance;
    steady_seen  <= rst_n && steady;
  end

  a_balance :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    steady_seen |-> balance == balance_seen);

  for (genvar c = 0; c < `DL_NCELLS; c++) begin : g_cell
    // An idle cell carries neither credit nor debt, and no cell banks past its cap
    a_idle_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      !in_flight_seen[c] |-> deficit_reg[c] == '0);

    a_deficit_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_flight_seen[c] |-> deficit_reg[c] <= DEFICIT_CAP);

    // CNT_CYCLES only grows, by at most one tile charge per cycle
    a_cycles_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      cell_cnt_cycles[c*`DL_COUNTER_W+:`DL_COUNTER_W] - $past(
        cell_cnt_cycles[c*`DL_COUNTER_W+:`DL_COUNTER_W]
    ) <= MAX_TILE_CYCLES);
  end

endmodule

bind dl_jobq dl_jobq_checker u_dl_jobq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_killed(job_killed),
    .rdc_valid(rdc_valid),
    .rdc_ready(rdc_ready),
    .rdc_addr(rdc_addr),
    .rdc_beats(rdc_beats),
    .rdc_dest(rdc_dest),
    .rdc_dest_index(rdc_dest_index),
    .rdc_job(rdc_job),
    .rdc_urgent(rdc_urgent),
    .rdc_cell(rdc_cell),
    .rdc_win_base(rdc_win_base),
    .rdc_win_limit(rdc_win_limit),
    .cell_win_base(cell_win_base),
    .cell_win_limit(cell_win_limit),
    .turn_valid(turn_valid),
    .turn_ready(turn_ready),
    .turn_job(turn_job),
    .turn_ntiles(turn_ntiles),
    .turn_prb0(turn_prb0),
    .turn_block0(turn_block0),
    .turn_nblocks(turn_nblocks),
    .turn_llr_bytes(turn_llr_bytes),
    .turn_cell(turn_cell),
    .turn_win_base(turn_win_base),
    .turn_win_limit(turn_win_limit),
    .tile_valid(tile_valid),
    .tile_ready(tile_ready),
    .tile_job(tile_job),
    .tile_iq_addr(tile_iq_addr),
    .tile_beats(tile_beats),
    .tile_first_of_block(tile_first_of_block),
    .tile_last_of_block(tile_last_of_block),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .blk_job(blk_job),
    .blk_hentry(blk_hentry),
    .blk_block(blk_block),
    .blk_ntiles(blk_ntiles),
    .blk_noise(blk_noise),
    .blk_done_valid(blk_done_valid),
    .blk_done_job(blk_done_job),
    .cmp_valid(cmp_valid),
    .cmp_ready(cmp_ready),
    .cmp_job(cmp_job),
    .cmp_cell(cmp_cell),
    .cmp_status(cmp_status),
    .cmp_code(cmp_code),
    .cmp_tag(cmp_tag),
    .cmp_res(cmp_res),
    .cmp_iters(cmp_iters),
    .cmp_degraded(cmp_degraded),
    .cmp_flags(cmp_flags),
    .cmp_age(cmp_age),
    .cmp_deadline(u_arb.cmp_deadline_reg),
    .cell_turn_req(turn_req),
    .cell_turn_urgent(turn_urgent),
    .seq_idle(u_seq.seq_state_reg == u_seq.SEQ_IDLE),
    .turn_pick(turn_pick),
    .turn_pick_cell(turn_pick_cell),
    .kill_valid(kill_valid),
    .kill_job(kill_job)
);

bind dl_jobq_cell dl_jobq_cell_checker #(
    .IW(`DL_RING_IDX_W)
) u_dl_jobq_cell_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cell_index(cell_index),
    .rq_valid(rq_valid),
    .rq_grant(rq_grant),
    .rq_fields({rq_urgent, rq_dest, rq_addr, rq_beats, rq_job, h_fill_entry}),
    .rds_valid(rds_valid_reg),
    .rds_dest(rds_dest_reg),
    .rds_job(rds_job_reg),
    .rds_error(rds_error_reg),
    .aborting(aborting),
    .abort_start(abort_start),
    .retire_valid(retire_valid),
    .retire_failed(retire_failed),
    .cmp_req(cmp_req),
    .cmp_ack(cmp_ack),
    .cmp_fields({cmp_job, cmp_status, cmp_code, cmp_tag, cmp_slot, cmp_res, cmp_iters, cmp_degraded, cmp_err_addr}),
    .cmp_age(cmp_age),
    .cmp_flags(cmp_flags),
    .cmp_deadline(cmp_deadline),
    .racc_valid(racc_valid_reg),
    .racc_job(racc_job_reg),
    .slot_states({slot_state[1], slot_state[0]}),
    .chk_req(chk_req),
    .chk_now(chk_now),
    .turn_req(turn_req),
    .turn_fields({turn_urgent, turn_ntiles, turn_block0, turn_nblocks, turn_llr_bytes}),
    .turn_fields_now({slot_urgent[admit_slot_reg] && turn_prb0 == '0, admit_ntiles, admit_block0, admit_nblocks,
                      admit_llr_bytes}),
    .turn_now(admit_turn_req),
    .blk_ready(blk_ready),
    .blk_noise(blk_noise),
    .blk_ready_now(admit_blk_ready),
    .blk_noise_now(admit_blk_noise),
    .job_killed(job_killed),
    .admit_slot(admit_slot_reg),
    .in_flight(in_flight),
    .dring_clear(dring_clear),
    .dring_size(dring_size),
    .cring_size(cring_size),
    .cons_reg(cons_index),
    .posted(posted),
    .cring_prod(cring_prod),
    .cring_cons(cring_cons),
    .reserved_count(reserved_count),
    .can_reserve(can_reserve),
    .grant_fetch(grant_fetch),
    .free_slot(free_slot),
    .cmp_take(cmp_load),
    .slot_ready(slot_ready),
    .cmp_slot_sel(cmp_slot_sel),
    .drop0(drop0),
    .drop1(drop1),
    .aborting_reg(abort_active),
    .abort_index_reg(abort_index),
    .abort_fail(retire_valid && retire_failed && abort_active)
);

bind dl_jobq_sched dl_jobq_sched_checker #(
    .DEFICIT_W(DEFICIT_W),
    .DEFICIT_CAP(DEFICIT_CAP),
    .DEFICIT_FLOOR(DEFICIT_FLOOR),
    .ACC_W(ACC_W),
    .ROUND_W(ROUND_W),
    .CREDIT_W(CREDIT_W),
    .LEAD_UNITS(LEAD_UNITS)
) u_dl_jobq_sched_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cell_in_flight(cell_in_flight),
    .cell_weight(cell_weight),
    .weight_reg(weight_reg),
    .acc_reg(acc_reg),
    .round_weight_reg(round_weight_reg),
    .refill(refill),
    .deficit_sum(deficit_sum),
    .t3_valid_reg(t3_valid_reg),
    .t3_cell_reg(t3_cell_reg),
    .t3_credit_reg(t3_credit_reg),
    .r2_valid_reg(r2_valid_reg),
    .r2_cell_reg(r2_cell_reg),
    .r2_credit_reg(r2_credit_reg),
    .eligible(eligible),
    .urgent(urgent),
    .deficit_reg(deficit_reg),
    .pick_valid(pick_valid),
    .pick_cell(pick_cell),
    .pick_take(pick_take),
    .cell_cnt_cycles(cell_cnt_cycles)
);
