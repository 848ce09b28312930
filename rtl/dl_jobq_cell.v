// One cell of the job queue: ring fetch, two job slots, aborts and deadlines
//
// The cell takes descriptors from its ring one at a time into a single
// descriptor buffer, which stays with the job until the job's last channel
// block has gone to dl_chan. The two job slots let one job drain while the
// next is fetched and admitted. Completions leave strictly in ring order, and
// the admission state of the job (H-store entry, noise words, turns) sits in
// dl_jobq_admit.

`include "dl_defs.vh"

module dl_jobq_cell (
    input wire clk,
    input wire rst_n,

    input wire [`DL_CELL_W-1:0] cell_index,

    input wire [`DL_COUNTER_W-1:0] now,

    // Cell context
    input wire                      global_enable,
    input wire                      enable,
    input wire                      abort_on_deadline,
    input wire                      abort_start,
    input wire                      doorbell,
    input wire                      dring_clear,
    input wire                      halted,
    input wire [`DL_DEADLINE_W-1:0] deadline_default,
    input wire [    `DL_ADDR_W-1:0] dring_base,
    input wire [`DL_RING_IDX_W-1:0] dring_size,
    input wire [`DL_RING_IDX_W-1:0] dring_prod,
    input wire [`DL_RING_IDX_W-1:0] cring_size,
    input wire [`DL_RING_IDX_W-1:0] cring_cons,
    input wire [`DL_RING_IDX_W-1:0] cring_prod,

    output wire [`DL_RING_IDX_W-1:0] dring_cons,
    output wire                      busy,
    output wire                      aborting,
    output wire                      dlmiss,

    // Read requests
    output reg                    rq_valid,
    output reg                    rq_urgent,
    output reg  [ `DL_DEST_W-1:0] rq_dest,
    output reg  [ `DL_ADDR_W-1:0] rq_addr,
    output reg  [`DL_BEATS_W-1:0] rq_beats,
    output reg  [  `DL_JOB_W-1:0] rq_job,
    input  wire                   rq_grant,

    // Read data and status
    input wire                        rdd_valid,
    input wire [      `DL_DEST_W-1:0] rdd_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    input wire [     `DL_BEATS_W-1:0] rdd_beat,
    input wire [      `DL_DATA_W-1:0] rdd_data,
    input wire                        rds_valid,
    input wire [       `DL_JOB_W-1:0] rds_job,
    input wire [      `DL_DEST_W-1:0] rds_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rds_dest_index,
    input wire                        rds_error,
    input wire [      `DL_ADDR_W-1:0] rds_err_addr,
    input wire                        rds_err_window,

    // Validation
    output wire                            chk_req,
    output wire [          `DL_DATA_W-1:0] desc,
    input  wire                            chk_done,
    input  wire [        `DL_STATUS_W-1:0] chk_status,
    input  wire [          `DL_CODE_W-1:0] chk_code,
    input  wire [          `DL_ADDR_W-1:0] chk_err_addr,
    input  wire [      `DL_TILE_KIB_W-1:0] chk_tile_kib,
    input  wire [         `DL_BEATS_W-1:0] chk_tile_beats,
    input  wire [       `DL_H_BEATS_W-1:0] chk_h_beats,
    input  wire [     `DL_BLOCK_KIB_W-1:0] chk_block_kib,
    input  wire [           `DL_PRB_W-1:0] chk_nblocks,
    input  wire [`DL_TILE_LLR_BYTES_W-1:0] chk_tile_llr_bytes,
    input  wire                            chk_mode,

    // Turn, tile and block admission
    output wire                         turn_req,
    output wire                         turn_urgent,
    output wire [        `DL_JOB_W-1:0] turn_job,
    output wire [        `DL_PRB_W-1:0] turn_prb0,
    output wire [ `DL_TURN_TILES_W-1:0] turn_ntiles,
    output wire [        `DL_PRB_W-1:0] turn_block0,
    output wire [ `DL_TURN_TILES_W-1:0] turn_nblocks,
    output wire [  `DL_LLR_BYTES_W-1:0] turn_llr_bytes,
    output wire [       `DL_ADDR_W-1:0] turn_iq_addr,
    output wire [`DL_TILE_STRIDE_W-1:0] turn_tile_stride,
    output wire [      `DL_BEATS_W-1:0] turn_tile_beats,
    output wire [      `DL_CHBLK_W-1:0] turn_chblk,
    output wire [        `DL_PRB_W-1:0] job_prb_count,
    output wire [     `DL_LAYERS_W-1:0] job_layers,
    output wire [    `DL_STREAMS_W-1:0] job_streams,
    output wire [    `DL_SYMBOLS_W-1:0] job_symbols,
    output wire [     `DL_QM_VEC_W-1:0] job_qm,
    output wire [ `DL_LAYER_MASK_W-1:0] job_tp,
    output wire                         job_mode,
    output wire [        `DL_CAP_W-1:0] job_cap,
    output wire [     `DL_BUDGET_W-1:0] job_budget,
    output wire [       `DL_ADDR_W-1:0] job_llr_addr,
    output wire [     `DL_STRIDE_W-1:0] job_llr_stride,
    output wire [       `DL_ADDR_W-1:0] job_sinr_addr,
    input  wire                         turn_taken,
    input  wire                         tile_taken,
    input  wire                         tile_slot,

    output wire                   blk_ready,
    output wire [  `DL_PRB_W-1:0] blk_block,
    output wire [`DL_NOISE_W-1:0] blk_noise,
    input  wire                   blk_taken,

    output wire [`DL_CELL_SLOTS-1:0] job_killed,
    input  wire [`DL_CELL_SLOTS-1:0] job_held,

    input wire                      turn_done_valid,
    input wire [     `DL_JOB_W-1:0] turn_done_job,
    input wire                      turn_done_error,
    input wire [    `DL_ADDR_W-1:0] turn_done_err_addr,
    input wire                      turn_done_err_window,
    input wire [`DL_TURN_RES_W-1:0] turn_done_res,

    input  wire                    hdone_valid,
    input  wire [`DL_HENTRY_W-1:0] hdone_hentry,
    output wire                    h_fill_entry,
    output wire                    h_use_entry,

    // Kill, completion and ring error requests
    output wire [`DL_CELL_SLOTS-1:0] kill_req,
    input  wire [`DL_CELL_SLOTS-1:0] kill_ack,

    output wire                      cmp_req,
    output wire [     `DL_JOB_W-1:0] cmp_job,
    output wire                      cmp_has_job,
    output wire [  `DL_STATUS_W-1:0] cmp_status,
    output wire [    `DL_CODE_W-1:0] cmp_code,
    output wire [   `DL_FLAGS_W-1:0] cmp_flags,
    output wire [ `DL_REC_TAG_W-1:0] cmp_tag,
    output wire [`DL_REC_SLOT_W-1:0] cmp_slot,
    output wire [`DL_REC_WORD_W-1:0] cmp_res,
    output wire [ `DL_COUNTER_W-1:0] cmp_age,
    output wire [    `DL_ADDR_W-1:0] cmp_err_addr,
    input  wire                      cmp_ack,

    input wire retire_valid,
    input wire retire_failed,

    output wire                  err_req,
    output wire [`DL_CODE_W-1:0] err_code,
    output wire [`DL_ADDR_W-1:0] err_addr,
    input  wire                  err_ack,

    output wire in_flight,

    input wire                 chan_singular_valid,
    input wire [`DL_JOB_W-1:0] chan_singular_job
);

  localparam IW = `DL_RING_IDX_W;

  // Job slot states
  localparam JOB_STATE_W = 3;
  localparam [JOB_STATE_W-1:0] JOB_FREE = 0;
  localparam [JOB_STATE_W-1:0] JOB_FETCH = 1;
  localparam [JOB_STATE_W-1:0] JOB_CHECK = 2;
  localparam [JOB_STATE_W-1:0] JOB_ADMIT = 3;
  localparam [JOB_STATE_W-1:0] JOB_DRAIN = 4;
  localparam [JOB_STATE_W-1:0] JOB_DONE = 5;

  // Outstanding turns and IQ reads of a slot
  localparam TURNS_OUT_W = 5;
  localparam IQ_OUT_W = 6;

  localparam [`DL_BEATS_W-1:0] ONE_BEAT = 1;
  localparam FLAG_BITS = 2;

  // Completion codes
  localparam [`DL_CODE_W-1:0] CODE_IQ = `DL_ERR_READ_IQ;
  localparam [`DL_CODE_W-1:0] CODE_H = `DL_ERR_READ_H;
  localparam [`DL_CODE_W-1:0] CODE_NOISE = `DL_ERR_READ_NOISE;
  localparam [`DL_CODE_W-1:0] CODE_WRITE = `DL_ERR_WRITE;
  localparam [`DL_CODE_W-1:0] CODE_WINDOW = `DL_ERR_WIN_BURST;
  localparam [`DL_CODE_W-1:0] CODE_ABORT_READ = `DL_ERR_ABORT_READ;
  localparam [`DL_CODE_W-1:0] CODE_ABORT_UNREAD = `DL_ERR_ABORT_UNREAD;
  localparam [`DL_CODE_W-1:0] CODE_DEADLINE = `DL_ERR_DEADLINE;

  integer i;

  wire [IW-1:0] one_idx = {{(IW - 1) {1'b0}}, 1'b1};
  wire [IW-1:0] cring_mask = cring_size | (cring_size - one_idx);

  // Ring state
  wire [IW-1:0] cons_index;
  wire [IW-1:0] reserved_count;
  wire [IW-1:0] posted;
  wire abort_active;
  wire [IW-1:0] abort_index;
  wire abort_now;
  wire fetch_stop;
  wire [`DL_COUNTER_W-1:0] doorbell_time;
  reg dlmiss_reg;
  reg older_reg;

  // Descriptor buffer
  reg [`DL_DATA_W-1:0] desc_reg;

  // Job slots
  reg [JOB_STATE_W-1:0] state_reg[0:`DL_CELL_SLOTS-1];
  reg killed_reg[0:`DL_CELL_SLOTS-1];
  reg kill_pending_reg[0:`DL_CELL_SLOTS-1];
  reg no_completion_reg[0:`DL_CELL_SLOTS-1];
  reg has_desc_reg[0:`DL_CELL_SLOTS-1];
  reg urgent_reg[0:`DL_CELL_SLOTS-1];
  reg missed_reg[0:`DL_CELL_SLOTS-1];
  reg singular_reg[0:`DL_CELL_SLOTS-1];
  reg validated_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_STATUS_W-1:0] status_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_CODE_W-1:0] code_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_ADDR_W-1:0] job_err_addr_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_ADDR_W-1:0] desc_addr_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_REC_TAG_W-1:0] tag_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_REC_SLOT_W-1:0] slot_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_REC_WORD_W-1:0] res_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_COUNTER_W-1:0] age_reg[0:`DL_CELL_SLOTS-1];
  reg [`DL_DEADLINE_W-1:0] deadline_reg[0:`DL_CELL_SLOTS-1];
  reg [TURNS_OUT_W-1:0] turns_out_reg[0:`DL_CELL_SLOTS-1];
  reg [IQ_OUT_W-1:0] iq_out_reg[0:`DL_CELL_SLOTS-1];

  // Read returns and time, registered at the cell's edge
  reg rdd_valid_reg;
  reg [`DL_DEST_W-1:0] rdd_dest_reg;
  reg [`DL_DEST_INDEX_W-1:0] rdd_dest_index_reg;
  reg [`DL_BEATS_W-1:0] rdd_beat_reg;
  reg [`DL_DATA_W-1:0] rdd_data_reg;
  reg rds_valid_reg;
  reg [`DL_JOB_W-1:0] rds_job_reg;
  reg [`DL_DEST_W-1:0] rds_dest_reg;
  reg [`DL_DEST_INDEX_W-1:0] rds_dest_index_reg;
  reg rds_error_reg;
  reg [`DL_ADDR_W-1:0] rds_err_addr_reg;
  reg rds_err_window_reg;
  reg [`DL_COUNTER_W-1:0] now_reg;

  // Admitting job, always the slot holding the descriptor buffer
  reg admit_slot_reg;
  wire want_h;
  wire h_first;
  wire [`DL_ADDR_W-1:0] h_addr;
  wire [`DL_BEATS_W-1:0] h_beats;
  wire want_noise;
  wire [`DL_ADDR_W-1:0] noise_addr;
  wire [`DL_BEATS_W-1:0] noise_beats;
  wire [`DL_CELL_SLOTS-1:0] h_reading;
  wire [`DL_CELL_SLOTS-1:0] noise_reading;
  wire admit_turn_req;
  wire blk_last;

  wire [`DL_DEADLINE_W-1:0] desc_deadline = desc_reg[`DL_DESC_DEADLINE];

  // Ring occupancy
  // CRING_PROD and the retire pulse move together, so the pulse counts at once
  wire [IW-1:0] reserved_now = reserved_count - {{(IW - 1) {1'b0}}, retire_valid};
  wire [IW-1:0] cring_used = (cring_prod + reserved_now - cring_cons) & cring_mask;
  wire can_reserve = cring_used < cring_size;
  wire [IW-1:0] cons_entry = cons_index & (dring_size - one_idx);
  wire [`DL_ADDR_W-1:0] cons_addr = dring_base + {{(`DL_ADDR_W - IW - `DL_BEAT_SHIFT) {1'b0}}, cons_entry,
      {`DL_BEAT_SHIFT{1'b0}}};

  // Slot bookkeeping
  wire slot0_free = state_reg[0] == JOB_FREE;
  wire slot1_free = state_reg[1] == JOB_FREE;
  wire cell_idle = slot0_free && slot1_free;
  wire free_slot = slot0_free ? 1'b0 : 1'b1;
  wire buffer_busy = (state_reg[0] == JOB_FETCH) || (state_reg[0] == JOB_CHECK) ||
      (state_reg[0] == JOB_ADMIT) || (state_reg[1] == JOB_FETCH) ||
      (state_reg[1] == JOB_CHECK) || (state_reg[1] == JOB_ADMIT);
  wire admit_live = state_reg[admit_slot_reg] == JOB_ADMIT && !killed_reg[admit_slot_reg];
  wire [`DL_JOB_W-1:0] admit_job = {cell_index, admit_slot_reg};

  wire want_fetch = global_enable && enable && !halted && !fetch_stop && !abort_active && posted != {IW{1'b0}} &&
      can_reserve && !buffer_busy && (slot0_free || slot1_free);

  // Input stage
  // Every input bit that lands in a register meets exactly one flop here, so
  // the hold delay at the edge of the hardened cell is one chain per bit. Time
  // is taken one cycle late, which leaves every age unchanged.
  wire rdd_own = rdd_valid && (rdd_dest == `DL_RD_DESC || rdd_dest == `DL_RD_NOISE) &&
      rdd_dest_index == {{(`DL_DEST_INDEX_W - `DL_CELL_W) {1'b0}}, cell_index};

  always @(posedge clk) begin
    if (!rst_n) begin
      rdd_valid_reg <= 1'b0;
      rdd_dest_reg <= {`DL_DEST_W{1'b0}};
      rdd_dest_index_reg <= {`DL_DEST_INDEX_W{1'b0}};
      rdd_beat_reg <= {`DL_BEATS_W{1'b0}};
      rds_valid_reg <= 1'b0;
      rds_job_reg <= {`DL_JOB_W{1'b0}};
      rds_dest_reg <= {`DL_DEST_W{1'b0}};
      rds_dest_index_reg <= {`DL_DEST_INDEX_W{1'b0}};
      rds_error_reg <= 1'b0;
      rds_err_addr_reg <= {`DL_ADDR_W{1'b0}};
      rds_err_window_reg <= 1'b0;
      now_reg <= {`DL_COUNTER_W{1'b0}};
    end else begin
      rdd_valid_reg <= rdd_valid;
      rdd_dest_reg <= rdd_dest;
      rdd_dest_index_reg <= rdd_dest_index;
      rdd_beat_reg <= rdd_beat;
      rds_valid_reg <= rds_valid;
      rds_job_reg <= rds_job;
      rds_dest_reg <= rds_dest;
      rds_dest_index_reg <= rds_dest_index;
      rds_error_reg <= rds_error;
      rds_err_addr_reg <= rds_err_addr;
      rds_err_window_reg <= rds_err_window;
      now_reg <= now;
    end
  end

  // Read beat payload, used only under its valid
  always @(posedge clk) begin
    if (rdd_own) begin
      rdd_data_reg <= rdd_data;
    end
  end

  // Inputs addressed to this cell
  wire rdd_desc = rdd_valid_reg && rdd_dest_reg == `DL_RD_DESC &&
      rdd_dest_index_reg == {{(`DL_DEST_INDEX_W - `DL_CELL_W) {1'b0}}, cell_index};
  wire rds_mine = rds_valid_reg && rds_job_reg[`DL_JOB_W-1:1] == cell_index;
  wire rds_desc = rds_mine && rds_dest_reg == `DL_RD_DESC;
  wire rds_iq = rds_mine && rds_dest_reg == `DL_RD_IQ;
  wire done_mine = turn_done_valid && turn_done_job[`DL_JOB_W-1:1] == cell_index;
  wire chk_mine = chk_done && state_reg[admit_slot_reg] == JOB_CHECK;
  wire check_pass = chk_mine && chk_status == `DL_ST_OK && !killed_reg[admit_slot_reg];

  // Deadlines only run for jobs that passed validation, from the cycle they pass
  wire [`DL_CELL_SLOTS-1:0] deadline_live = {
    validated_reg[1] || (check_pass && admit_slot_reg),
    validated_reg[0] || (check_pass && !admit_slot_reg)
  };

  // Completion candidate in ring order
  wire oldest = older_reg;
  wire oldest_done = state_reg[oldest] == JOB_DONE;
  wire other_done = state_reg[!oldest] == JOB_DONE && state_reg[oldest] == JOB_FREE;
  wire cmp_slot_sel = oldest_done ? oldest : !oldest;
  wire slot_ready = (oldest_done || other_done) && !no_completion_reg[cmp_slot_sel];
  wire unread_ready = abort_active && cell_idle && cons_index != abort_index && can_reserve;
  wire cmp_unread = !slot_ready;
  assign cmp_req = slot_ready || unread_ready;

  // A slot without a completion retires as soon as it is done
  wire drop0 = state_reg[0] == JOB_DONE && no_completion_reg[0];
  wire drop1 = state_reg[1] == JOB_DONE && no_completion_reg[1];

  // Read request, one kind at a time
  always @(*) begin
    rq_valid = 1'b0;
    rq_urgent = 1'b0;
    rq_dest = `DL_RD_DESC;
    rq_addr = cons_addr;
    rq_beats = ONE_BEAT;
    rq_job = {cell_index, free_slot};
    if (want_fetch) begin
      rq_valid  = 1'b1;
      rq_urgent = cell_idle;
    end else if (want_h) begin
      rq_valid = 1'b1;
      rq_urgent = urgent_reg[admit_slot_reg] && h_first;
      rq_dest = `DL_RD_HSTORE;
      rq_addr = h_addr;
      rq_beats = h_beats;
      rq_job = admit_job;
    end else if (want_noise) begin
      rq_valid = 1'b1;
      rq_dest  = `DL_RD_NOISE;
      rq_addr  = noise_addr;
      rq_beats = noise_beats;
      rq_job   = admit_job;
    end
  end

  wire grant_fetch = rq_grant && want_fetch;
  wire grant_h = rq_grant && !want_fetch && want_h;
  wire grant_noise = rq_grant && !want_fetch && !want_h && want_noise;

  // Per-slot events
  reg [`DL_CELL_SLOTS-1:0] kill_now;
  reg [`DL_STATUS_W-1:0] kill_status[0:`DL_CELL_SLOTS-1];
  reg [`DL_CODE_W-1:0] kill_code[0:`DL_CELL_SLOTS-1];
  reg [`DL_ADDR_W-1:0] kill_addr[0:`DL_CELL_SLOTS-1];
  reg [`DL_CELL_SLOTS-1:0] miss_now;
  reg [`DL_CELL_SLOTS-1:0] drain_done;

  always @(*) begin
    for (i = 0; i < `DL_CELL_SLOTS; i = i + 1) begin
      kill_now[i] = 1'b0;
      kill_status[i] = `DL_ST_ABORTED;
      kill_code[i] = CODE_ABORT_READ;
      kill_addr[i] = desc_addr_reg[i];

      // Lower status wins within a cycle, so test from the highest down. A
      // failed completion write kills too, but those records are never written.
      if (retire_valid && retire_failed) begin
        kill_now[i] = 1'b1;
      end
      if (deadline_live[i] && deadline_reg[i] != {`DL_DEADLINE_W{1'b0}} && !missed_reg[i] && abort_on_deadline &&
          age_reg[i] >= deadline_reg[i]) begin
        kill_now[i] = 1'b1;
        kill_status[i] = `DL_ST_DEADLINE_KILL;
        kill_code[i] = CODE_DEADLINE;
        kill_addr[i] = desc_addr_reg[i];
      end
      if (abort_start) begin
        kill_now[i] = 1'b1;
        kill_status[i] = `DL_ST_ABORTED;
        kill_code[i] = CODE_ABORT_READ;
        kill_addr[i] = desc_addr_reg[i];
      end
      if (rds_valid_reg && rds_error_reg && rds_job_reg == {cell_index, i[0]} &&
          (rds_dest_reg == `DL_RD_IQ || rds_dest_reg == `DL_RD_HSTORE || rds_dest_reg == `DL_RD_NOISE) &&
          rds_err_window_reg) begin
        kill_now[i] = 1'b1;
        kill_status[i] = `DL_ST_WINDOW_ERR;
        kill_code[i] = CODE_WINDOW;
        kill_addr[i] = rds_err_addr_reg;
      end
      if (done_mine && turn_done_error && turn_done_job[0] == i[0]) begin
        kill_now[i] = 1'b1;
        kill_status[i] = turn_done_err_window ? `DL_ST_WINDOW_ERR : `DL_ST_WRITE_ERR;
        kill_code[i] = turn_done_err_window ? CODE_WINDOW : CODE_WRITE;
        kill_addr[i] = turn_done_err_addr;
      end
      if (rds_valid_reg && rds_error_reg && rds_job_reg == {cell_index, i[0]} &&
          (rds_dest_reg == `DL_RD_IQ || rds_dest_reg == `DL_RD_HSTORE || rds_dest_reg == `DL_RD_NOISE) &&
          !rds_err_window_reg) begin
        kill_now[i] = 1'b1;
        kill_status[i] = `DL_ST_READ_ERR;
        kill_code[i] = (rds_dest_reg == `DL_RD_IQ) ? CODE_IQ :
            (rds_dest_reg == `DL_RD_HSTORE) ? CODE_H : CODE_NOISE;
        kill_addr[i] = rds_err_addr_reg;
      end

      // Only running jobs are killed
      if (!(state_reg[i] == JOB_CHECK || state_reg[i] == JOB_ADMIT ||
            state_reg[i] == JOB_DRAIN) || killed_reg[i]) begin
        kill_now[i] = 1'b0;
      end

      // Deadline miss, counted once per job. Slot 1 waits a cycle behind slot 0.
      miss_now[i] = deadline_live[i] && deadline_reg[i] != {`DL_DEADLINE_W{1'b0}} && !missed_reg[i] &&
          age_reg[i] >= deadline_reg[i] && state_reg[i] != JOB_FREE &&
          !(cmp_ack && slot_ready && cmp_slot_sel == i[0]);
      if (i == 1 && miss_now[0]) begin
        miss_now[i] = 1'b0;
      end

      drain_done[i] = state_reg[i] == JOB_DRAIN && turns_out_reg[i] == {TURNS_OUT_W{1'b0}} &&
          iq_out_reg[i] == {IQ_OUT_W{1'b0}} && !kill_pending_reg[i] && !job_held[i] &&
          !h_reading[i] && !noise_reading[i];
    end
  end

  // Descriptor ring, aborts and doorbell records
  wire retire_drop = drop0 || drop1;
  wire cons_step_unread = cmp_ack && !slot_ready;

  dl_jobq_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .now(now_reg),
      .abort_start(abort_start),
      .doorbell(doorbell),
      .dring_clear(dring_clear),
      .halted(halted),
      .dring_size(dring_size),
      .dring_prod(dring_prod),
      .cell_idle(cell_idle),
      .grant_fetch(grant_fetch),
      .desc_status(rds_desc),
      .desc_error(rds_error_reg),
      .desc_err_window(rds_err_window_reg),
      .desc_err_addr(desc_addr_reg[rds_job_reg[0]]),
      .unread_taken(cons_step_unread),
      .retire_valid(retire_valid),
      .retire_failed(retire_failed),
      .retire_drop(retire_drop),
      .cons_index(cons_index),
      .reserved_count(reserved_count),
      .posted(posted),
      .abort_active(abort_active),
      .abort_index(abort_index),
      .abort_now(abort_now),
      .fetch_stop(fetch_stop),
      .doorbell_time(doorbell_time),
      .err_req(err_req),
      .err_code(err_code),
      .err_addr(err_addr),
      .err_ack(err_ack)
  );

  // Job slots
  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg  <= 1'b0;
      dlmiss_reg <= 1'b0;
      for (i = 0; i < `DL_CELL_SLOTS; i = i + 1) begin
        state_reg[i] <= JOB_FREE;
        killed_reg[i] <= 1'b0;
        kill_pending_reg[i] <= 1'b0;
        no_completion_reg[i] <= 1'b0;
        has_desc_reg[i] <= 1'b0;
        urgent_reg[i] <= 1'b0;
        missed_reg[i] <= 1'b0;
        singular_reg[i] <= 1'b0;
        validated_reg[i] <= 1'b0;
        status_reg[i] <= {`DL_STATUS_W{1'b0}};
        code_reg[i] <= {`DL_CODE_W{1'b0}};
        job_err_addr_reg[i] <= {`DL_ADDR_W{1'b0}};
        desc_addr_reg[i] <= {`DL_ADDR_W{1'b0}};
        tag_reg[i] <= {`DL_REC_TAG_W{1'b0}};
        slot_reg[i] <= {`DL_REC_SLOT_W{1'b0}};
        res_reg[i] <= {`DL_REC_WORD_W{1'b0}};
        age_reg[i] <= {`DL_COUNTER_W{1'b0}};
        deadline_reg[i] <= {`DL_DEADLINE_W{1'b0}};
        turns_out_reg[i] <= {TURNS_OUT_W{1'b0}};
        iq_out_reg[i] <= {IQ_OUT_W{1'b0}};
      end
    end else begin
      dlmiss_reg <= miss_now[0] || miss_now[1];

      if (grant_fetch && cell_idle) begin
        older_reg <= free_slot;
      end else if (cmp_ack && slot_ready) begin
        older_reg <= !cmp_slot_sel;
      end else if (drop0 && older_reg == 1'b0) begin
        older_reg <= 1'b1;
      end else if (drop1 && older_reg == 1'b1) begin
        older_reg <= 1'b0;
      end

      for (i = 0; i < `DL_CELL_SLOTS; i = i + 1) begin
        // Age runs from the doorbell and saturates
        if (age_reg[i] != {`DL_COUNTER_W{1'b1}}) begin
          age_reg[i] <= age_reg[i] + 1'b1;
        end

        if (miss_now[i]) begin
          missed_reg[i] <= 1'b1;
        end

        if (chan_singular_valid && chan_singular_job == {cell_index, i[0]} &&
            (state_reg[i] == JOB_ADMIT || state_reg[i] == JOB_DRAIN)) begin
          singular_reg[i] <= 1'b1;
        end

        // Kill requests
        if (kill_now[i]) begin
          killed_reg[i] <= 1'b1;
          status_reg[i] <= kill_status[i];
          code_reg[i] <= kill_code[i];
          job_err_addr_reg[i] <= kill_addr[i];
          if (state_reg[i] != JOB_CHECK) begin
            kill_pending_reg[i] <= 1'b1;
          end
        end
        if (kill_ack[i]) begin
          kill_pending_reg[i] <= 1'b0;
        end

        // Turn and tile accounting
        turns_out_reg[i] <= turns_out_reg[i] +
            {{(TURNS_OUT_W - 1) {1'b0}}, turn_taken && admit_slot_reg == i[0]} -
            {{(TURNS_OUT_W - 1) {1'b0}}, done_mine && turn_done_job[0] == i[0]};
        iq_out_reg[i] <= iq_out_reg[i] + {{(IQ_OUT_W - 1) {1'b0}}, tile_taken && tile_slot == i[0]} -
            {{(IQ_OUT_W - 1) {1'b0}}, rds_iq && rds_job_reg[0] == i[0]};
        if (done_mine && turn_done_job[0] == i[0]) begin
          res_reg[i] <= res_reg[i] + {{(`DL_REC_WORD_W - `DL_TURN_RES_W) {1'b0}}, turn_done_res};
        end

        case (state_reg[i])
          JOB_FREE: begin
            if (grant_fetch && free_slot == i[0]) begin
              state_reg[i] <= JOB_FETCH;
              killed_reg[i] <= 1'b0;
              kill_pending_reg[i] <= 1'b0;
              no_completion_reg[i] <= 1'b0;
              has_desc_reg[i] <= 1'b0;
              urgent_reg[i] <= cell_idle;
              missed_reg[i] <= 1'b0;
              singular_reg[i] <= 1'b0;
              validated_reg[i] <= 1'b0;
              status_reg[i] <= `DL_ST_OK;
              code_reg[i] <= {`DL_CODE_W{1'b0}};
              job_err_addr_reg[i] <= {`DL_ADDR_W{1'b0}};
              desc_addr_reg[i] <= cons_addr;
              tag_reg[i] <= {`DL_REC_TAG_W{1'b0}};
              slot_reg[i] <= {`DL_REC_SLOT_W{1'b0}};
              res_reg[i] <= {`DL_REC_WORD_W{1'b0}};
              age_reg[i] <= now_reg - doorbell_time;
              deadline_reg[i] <= deadline_default;
              turns_out_reg[i] <= {TURNS_OUT_W{1'b0}};
              iq_out_reg[i] <= {IQ_OUT_W{1'b0}};
            end
          end

          JOB_FETCH: begin
            if (rds_desc && rds_job_reg[0] == i[0]) begin
              if (rds_error_reg && !abort_now) begin
                state_reg[i] <= JOB_FREE;
              end else if (rds_error_reg || abort_now || no_completion_reg[i]) begin
                state_reg[i] <= JOB_DONE;
                status_reg[i] <= `DL_ST_ABORTED;
                code_reg[i] <= rds_error_reg ? CODE_ABORT_UNREAD : CODE_ABORT_READ;
                job_err_addr_reg[i] <= desc_addr_reg[i];
                has_desc_reg[i] <= !rds_error_reg;
                if (!rds_error_reg) begin
                  tag_reg[i]  <= desc_reg[`DL_DESC_TAG];
                  slot_reg[i] <= desc_reg[`DL_DESC_SLOT];
                end
              end else begin
                state_reg[i] <= JOB_CHECK;
                has_desc_reg[i] <= 1'b1;
                tag_reg[i] <= desc_reg[`DL_DESC_TAG];
                slot_reg[i] <= desc_reg[`DL_DESC_SLOT];
                if (desc_deadline != {`DL_DEADLINE_W{1'b0}}) begin
                  deadline_reg[i] <= desc_deadline;
                end
              end
            end
          end

          JOB_CHECK: begin
            if (kill_now[i] || killed_reg[i]) begin
              state_reg[i] <= JOB_DONE;
            end else if (chk_mine && admit_slot_reg == i[0]) begin
              if (chk_status != `DL_ST_OK) begin
                state_reg[i] <= JOB_DONE;
                status_reg[i] <= chk_status;
                code_reg[i] <= chk_code;
                job_err_addr_reg[i] <= (chk_status == `DL_ST_DESC_ERR) ? desc_addr_reg[i] :
                    chk_err_addr;
              end else begin
                state_reg[i] <= JOB_ADMIT;
                validated_reg[i] <= 1'b1;
              end
            end
          end

          JOB_ADMIT: begin
            if (kill_now[i] || killed_reg[i]) begin
              state_reg[i] <= JOB_DRAIN;
            end else if (blk_taken && blk_last) begin
              state_reg[i] <= JOB_DRAIN;
            end
          end

          JOB_DRAIN: begin
            if (drain_done[i]) begin
              state_reg[i] <= JOB_DONE;
            end
          end

          JOB_DONE: begin
            if ((cmp_ack && slot_ready && cmp_slot_sel == i[0]) ||
                (no_completion_reg[i] && (i == 0 ? drop0 : drop1))) begin
              state_reg[i] <= JOB_FREE;
            end
          end

          default: state_reg[i] <= JOB_FREE;
        endcase

        // A failed completion write drops every record still owed by the cell
        if (retire_valid && retire_failed && state_reg[i] != JOB_FREE) begin
          no_completion_reg[i] <= 1'b1;
        end
      end
    end
  end

  // Descriptor buffer
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_reg <= {`DL_DATA_W{1'b0}};
      admit_slot_reg <= 1'b0;
    end else begin
      if (grant_fetch) begin
        admit_slot_reg <= free_slot;
      end
      if (rdd_desc) begin
        desc_reg <= rdd_data_reg;
      end
    end
  end

  // Admission of the job holding the buffer
  wire [`DL_CELL_SLOTS-1:0] slot_dead = {
    killed_reg[1] || kill_now[1], killed_reg[0] || kill_now[0]
  };
  wire admit_setup = check_pass && !kill_now[admit_slot_reg];
  wire admit_kill = kill_now[admit_slot_reg] && state_reg[admit_slot_reg] == JOB_ADMIT;

  // A job leaves admission when its last block goes to dl_chan, which can be
  // before its last tiles are admitted. Those tiles must not count for the
  // next job, so we match them by slot.
  wire admit_tile_taken = tile_taken && tile_slot == admit_slot_reg;

  dl_jobq_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .cell_index(cell_index),
      .desc(desc_reg),
      .setup(admit_setup),
      .setup_tile_kib(chk_tile_kib),
      .setup_tile_beats(chk_tile_beats),
      .setup_h_beats(chk_h_beats),
      .setup_block_kib(chk_block_kib),
      .setup_nblocks(chk_nblocks),
      .setup_tile_llr_bytes(chk_tile_llr_bytes),
      .setup_mode(chk_mode),
      .admit_slot(admit_slot_reg),
      .admit_live(admit_live),
      .admit_kill(admit_kill),
      .slot_dead(slot_dead),
      .want_h(want_h),
      .h_first(h_first),
      .h_addr(h_addr),
      .h_beats(h_beats),
      .grant_h(grant_h),
      .want_noise(want_noise),
      .noise_addr(noise_addr),
      .noise_beats(noise_beats),
      .grant_noise(grant_noise),
      .h_reading(h_reading),
      .noise_reading(noise_reading),
      .h_fill_entry(h_fill_entry),
      .h_use_entry(h_use_entry),
      .rdd_valid(rdd_valid_reg),
      .rdd_dest(rdd_dest_reg),
      .rdd_dest_index(rdd_dest_index_reg),
      .rdd_beat(rdd_beat_reg),
      .rdd_data(rdd_data_reg),
      .rds_valid(rds_valid_reg),
      .rds_dest(rds_dest_reg),
      .rds_dest_index(rds_dest_index_reg),
      .rds_error(rds_error_reg),
      .hdone_valid(hdone_valid),
      .hdone_hentry(hdone_hentry),
      .turn_req(admit_turn_req),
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
      .tile_taken(admit_tile_taken),
      .blk_ready(blk_ready),
      .blk_block(blk_block),
      .blk_noise(blk_noise),
      .blk_last(blk_last),
      .blk_taken(blk_taken)
  );

  // Outputs
  assign dring_cons = cons_index;
  assign busy = !cell_idle || reserved_count != {IW{1'b0}} || abort_active;
  assign aborting = abort_active;
  assign dlmiss = dlmiss_reg;

  assign chk_req = state_reg[admit_slot_reg] == JOB_CHECK && !killed_reg[admit_slot_reg];
  assign desc = desc_reg;

  assign turn_req = admit_turn_req;
  assign turn_urgent = urgent_reg[admit_slot_reg] && turn_prb0 == {`DL_PRB_W{1'b0}};
  assign turn_job = admit_job;

  assign job_killed = {killed_reg[1], killed_reg[0]};

  assign kill_req = {kill_pending_reg[1], kill_pending_reg[0]};

  assign cmp_job = {cell_index, cmp_slot_sel};
  assign cmp_has_job = !cmp_unread && has_desc_reg[cmp_slot_sel];
  assign cmp_status = cmp_unread ? `DL_ST_ABORTED : status_reg[cmp_slot_sel];
  assign cmp_code = cmp_unread ? CODE_ABORT_UNREAD : code_reg[cmp_slot_sel];
  assign cmp_flags = cmp_unread ? {`DL_FLAGS_W{1'b0}} :
      {{(`DL_FLAGS_W - FLAG_BITS) {1'b0}}, singular_reg[cmp_slot_sel], missed_reg[cmp_slot_sel]};
  assign cmp_tag = cmp_unread ? {`DL_REC_TAG_W{1'b0}} : tag_reg[cmp_slot_sel];
  assign cmp_slot = cmp_unread ? {`DL_REC_SLOT_W{1'b0}} : slot_reg[cmp_slot_sel];
  assign cmp_res = cmp_unread ? {`DL_REC_WORD_W{1'b0}} : res_reg[cmp_slot_sel];
  assign cmp_age = cmp_unread ? now_reg - doorbell_time : age_reg[cmp_slot_sel];
  assign cmp_err_addr = cmp_unread ? cons_addr : job_err_addr_reg[cmp_slot_sel];


  assign in_flight = !cell_idle;


endmodule
