// One cell of the job queue: ring fetch, two job slots, aborts and deadlines
//
// The cell takes descriptors from its ring one at a time into a single
// descriptor buffer, which stays with the job until the job's last channel
// block has gone to dl_chan. The two job slots let one job drain while the
// next is fetched and admitted. Completions leave strictly in ring order.
// Each slot's job state and completion record sit in dl_jobq_slot, and the
// admission state of the job (H-store entry, noise words, turns) in
// dl_jobq_admit. Every request to the parent's arbiters and scheduler
// leaves from a register at the cell's edge, so that no path crosses the edge
// of the hardened cell twice in one cycle.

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
    output wire                      dring_reading,
    output wire                      busy,
    output wire                      aborting,
    output wire                      dlmiss,

    // Read requests
    output wire                   rq_valid,
    output wire                   rq_urgent,
    output wire [ `DL_DEST_W-1:0] rq_dest,
    output wire [ `DL_ADDR_W-1:0] rq_addr,
    output wire [`DL_BEATS_W-1:0] rq_beats,
    output wire [  `DL_JOB_W-1:0] rq_job,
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
    input  wire                            chk_ok,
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
    input  wire                   blk_slot,
    input  wire                   blk_done,
    input  wire                   blk_done_slot,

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
    output wire [  `DL_STATUS_W-1:0] cmp_status,
    output wire [    `DL_CODE_W-1:0] cmp_code,
    output wire [   `DL_FLAGS_W-1:0] cmp_flags,
    output wire [ `DL_REC_TAG_W-1:0] cmp_tag,
    output wire [`DL_REC_SLOT_W-1:0] cmp_slot,
    output wire [`DL_REC_WORD_W-1:0] cmp_res,
    output wire [`DL_REC_WORD_W-1:0] cmp_iters,
    output wire [`DL_REC_WORD_W-1:0] cmp_degraded,
    output wire [ `DL_COUNTER_W-1:0] cmp_age,
    output wire [`DL_DEADLINE_W-1:0] cmp_deadline,
    output wire [    `DL_ADDR_W-1:0] cmp_err_addr,
    input  wire                      cmp_ack,
    input  wire                      cmp_missed,

    input wire retire_valid,
    input wire retire_failed,

    output wire                  err_req,
    output wire [`DL_CODE_W-1:0] err_code,
    output wire [`DL_ADDR_W-1:0] err_addr,
    input  wire                  err_ack,

    output wire in_flight,

    input wire                 chan_singular_valid,
    input wire [`DL_JOB_W-1:0] chan_singular_job,

    // REs leaving the search
    input wire                   racc_valid,
    input wire [  `DL_JOB_W-1:0] racc_job,
    input wire [`DL_ITERS_W-1:0] racc_iters,
    input wire                   racc_degraded
);

  localparam IW = `DL_RING_IDX_W;

  // Job slot states
  localparam JOB_STATE_W = 3;
  localparam [JOB_STATE_W-1:0] JOB_FREE = 0;
  localparam [JOB_STATE_W-1:0] JOB_FETCH = 1;
  localparam [JOB_STATE_W-1:0] JOB_CHECK = 2;
  localparam [JOB_STATE_W-1:0] JOB_ADMIT = 3;
  localparam [JOB_STATE_W-1:0] JOB_DONE = 5;

  localparam [`DL_BEATS_W-1:0] ONE_BEAT = 1;
  localparam FLAG_BITS = 2;
  localparam FLAG_MISSED = 0;

  // Deadline misses waiting for their pulse
  localparam MISS_OWED_W = 3;

  // Blocks of one job slot between their start and their bank commit in dl_chan
  localparam CHAN_BLOCKS_W = 4;

  // Completion code of an unread entry
  localparam [`DL_CODE_W-1:0] CODE_ABORT_UNREAD = `DL_ERR_ABORT_UNREAD;

  genvar slot;

  wire [IW-1:0] one_idx = {{(IW - 1) {1'b0}}, 1'b1};

  // Ring state
  wire [IW-1:0] cons_index;
  wire [IW-1:0] reserved_count;
  wire abort_active;
  wire [IW-1:0] abort_index;
  wire abort_now;
  wire fetch_stop;
  wire [`DL_COUNTER_W-1:0] doorbell_time;
  reg dlmiss_reg;
  reg [MISS_OWED_W-1:0] miss_owed_reg;
  reg older_reg;

  // Descriptor buffer
  reg [`DL_DATA_W-1:0] desc_reg;

  // Job slots
  wire [JOB_STATE_W-1:0] slot_state[0:`DL_CELL_SLOTS-1];
  wire slot_killed[0:`DL_CELL_SLOTS-1];
  wire slot_kill_now[0:`DL_CELL_SLOTS-1];
  wire slot_kill_pending[0:`DL_CELL_SLOTS-1];
  wire slot_no_completion[0:`DL_CELL_SLOTS-1];
  wire slot_urgent[0:`DL_CELL_SLOTS-1];
  wire slot_miss_now[0:`DL_CELL_SLOTS-1];
  wire slot_drop[0:`DL_CELL_SLOTS-1];
  wire [`DL_ADDR_W-1:0] slot_desc_addr[0:`DL_CELL_SLOTS-1];
  wire rec_missed[0:`DL_CELL_SLOTS-1];
  wire rec_singular[0:`DL_CELL_SLOTS-1];
  wire [`DL_STATUS_W-1:0] rec_status[0:`DL_CELL_SLOTS-1];
  wire [`DL_CODE_W-1:0] rec_code[0:`DL_CELL_SLOTS-1];
  wire [`DL_ADDR_W-1:0] rec_err_addr[0:`DL_CELL_SLOTS-1];
  wire [`DL_REC_TAG_W-1:0] rec_tag[0:`DL_CELL_SLOTS-1];
  wire [`DL_REC_SLOT_W-1:0] rec_slot[0:`DL_CELL_SLOTS-1];
  wire [`DL_REC_WORD_W-1:0] rec_res[0:`DL_CELL_SLOTS-1];
  wire [`DL_REC_WORD_W-1:0] rec_iters[0:`DL_CELL_SLOTS-1];
  wire [`DL_REC_WORD_W-1:0] rec_degraded[0:`DL_CELL_SLOTS-1];
  wire [`DL_COUNTER_W-1:0] rec_age[0:`DL_CELL_SLOTS-1];
  wire [`DL_DEADLINE_W-1:0] rec_deadline[0:`DL_CELL_SLOTS-1];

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
  reg [`DL_CELL_W-1:0] cell_index_reg;
  reg [`DL_TURN_RES_W-1:0] turn_done_res_reg;
  reg [`DL_ADDR_W-1:0] dring_base_reg;
  reg [IW-1:0] dring_size_reg;
  reg [IW-1:0] dring_entry_mask_reg;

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
  wire admit_fill_entry;
  wire admit_turn_req;
  wire [`DL_TURN_TILES_W-1:0] admit_ntiles;
  wire [`DL_PRB_W-1:0] admit_block0;
  wire [`DL_TURN_TILES_W-1:0] admit_nblocks;
  wire [`DL_LLR_BYTES_W-1:0] admit_llr_bytes;
  wire admit_blk_ready;
  wire [`DL_NOISE_W-1:0] admit_blk_noise;
  wire blk_last;

  wire can_reserve;
  wire [IW-1:0] posted;
  wire posted_any;
  reg posted_over_reg;
  wire [IW-1:0] cons_entry = cons_index & dring_entry_mask_reg;
  wire [`DL_ADDR_W-1:0] cons_addr = dring_base_reg + {{(`DL_ADDR_W - IW - `DL_BEAT_SHIFT) {1'b0}}, cons_entry,
      {`DL_BEAT_SHIFT{1'b0}}};

  // Blocks in dl_chan per job slot
  // dl_chan finishes every block it has started, also for a killed job, and
  // sends its SINR record under the job number, which dl_tile matches by job
  // number and block. A slot therefore takes a new descriptor only once
  // dl_chan has committed every block of the slot's last job, and until then
  // the cell fetches into its other slot.
  reg [CHAN_BLOCKS_W-1:0] chan_blocks_reg[0:`DL_CELL_SLOTS-1];

  always @(posedge clk) begin : chan_block_count
    integer s;
    if (!rst_n) begin
      for (s = 0; s < `DL_CELL_SLOTS; s = s + 1) begin
        chan_blocks_reg[s] <= {CHAN_BLOCKS_W{1'b0}};
      end
    end else begin
      for (s = 0; s < `DL_CELL_SLOTS; s = s + 1) begin
        chan_blocks_reg[s] <= chan_blocks_reg[s] +
            {{(CHAN_BLOCKS_W - 1) {1'b0}}, blk_taken && blk_slot == s[0]} -
            {{(CHAN_BLOCKS_W - 1) {1'b0}}, blk_done && blk_done_slot == s[0]};
      end
    end
  end

  // Slot bookkeeping
  wire slot0_free = slot_state[0] == JOB_FREE;
  wire slot1_free = slot_state[1] == JOB_FREE;
  wire slot0_open = slot0_free && chan_blocks_reg[0] == {CHAN_BLOCKS_W{1'b0}};
  wire slot1_open = slot1_free && chan_blocks_reg[1] == {CHAN_BLOCKS_W{1'b0}};
  wire cell_idle = slot0_free && slot1_free;
  wire free_slot = slot0_open ? 1'b0 : 1'b1;
  wire buffer_busy = (slot_state[0] == JOB_FETCH) || (slot_state[0] == JOB_CHECK) ||
      (slot_state[0] == JOB_ADMIT) || (slot_state[1] == JOB_FETCH) ||
      (slot_state[1] == JOB_CHECK) || (slot_state[1] == JOB_ADMIT);
  wire admit_live = slot_state[admit_slot_reg] == JOB_ADMIT && !slot_killed[admit_slot_reg];
  wire [`DL_JOB_W-1:0] admit_job = {cell_index_reg, admit_slot_reg};

  // Posted descriptors beyond the ring size are never fetched
  // With a power-of-two size, a count above it sets the size bit and a lower
  // bit together, so no compare is needed behind the context inputs. The
  // count is a carry chain behind DRING_PROD, so the test is registered and
  // acts a cycle late. A DRING_PROD write that overruns the ring halts the
  // cell at the edge it shows, and the count only falls otherwise, so the
  // late test never lets a fetch through.
  wire posted_over = |(posted & dring_size_reg) && |(posted & dring_entry_mask_reg);
  wire posted_fetchable = posted_any && !posted_over_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      posted_over_reg <= 1'b0;
    end else begin
      posted_over_reg <= posted_over;
    end
  end

  wire want_fetch = global_enable && enable && !halted && !fetch_stop && !abort_active && posted_fetchable &&
      can_reserve && !buffer_busy && (slot0_open || slot1_open);

  // Input stage
  // Every input bit that lands in a register meets exactly one flop here, so
  // the hold delay at the edge of the hardened cell is one chain per bit. Time
  // is taken one cycle late, which leaves every age unchanged. A turn's result
  // reaches the slots a cycle after its turn_done_valid, which is still before
  // the slot can offer its record.
  //
  // The ring base and size are taken a cycle late too. They are locked while
  // the cell is enabled or busy, and dl_regs applies a write one cycle before
  // its value shows, so the enable, abort or doorbell of the next write shows
  // no sooner than the copies. A size write also clears the ring in the cycle
  // it is applied.
  wire rdd_own = rdd_valid && (rdd_dest == `DL_RD_DESC || rdd_dest == `DL_RD_NOISE) &&
      rdd_dest_index == {{(`DL_DEST_INDEX_W - `DL_CELL_W) {1'b0}}, cell_index_reg};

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
      turn_done_res_reg <= {`DL_TURN_RES_W{1'b0}};
      dring_base_reg <= {`DL_ADDR_W{1'b0}};
      dring_size_reg <= {IW{1'b0}};
      dring_entry_mask_reg <= {IW{1'b0}};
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
      turn_done_res_reg <= turn_done_res;
      dring_base_reg <= dring_base;
      dring_size_reg <= dring_size;
      dring_entry_mask_reg <= dring_size - one_idx;
    end
  end

  // Read beat payload, used only under its valid
  always @(posedge clk) begin
    if (rdd_own) begin
      rdd_data_reg <= rdd_data;
    end
  end

  // The index is tied off in the parent, so its register needs no reset
  always @(posedge clk) begin
    cell_index_reg <= cell_index;
  end

  // Inputs addressed to this cell
  wire rdd_desc = rdd_valid_reg && rdd_dest_reg == `DL_RD_DESC &&
      rdd_dest_index_reg == {{(`DL_DEST_INDEX_W - `DL_CELL_W) {1'b0}}, cell_index_reg};
  wire rds_mine = rds_valid_reg && rds_job_reg[`DL_JOB_W-1:1] == cell_index_reg;
  wire rds_desc = rds_mine && rds_dest_reg == `DL_RD_DESC;
  wire chk_mine = chk_done && slot_state[admit_slot_reg] == JOB_CHECK;
  wire check_pass = chk_mine && chk_ok && !slot_killed[admit_slot_reg];

  // Completion candidate in ring order
  wire oldest = older_reg;
  wire oldest_done = slot_state[oldest] == JOB_DONE;
  wire other_done = slot_state[!oldest] == JOB_DONE && slot_state[oldest] == JOB_FREE;
  wire cmp_slot_sel = oldest_done ? oldest : !oldest;
  wire slot_ready = (oldest_done || other_done) && !slot_no_completion[cmp_slot_sel];
  wire unread_ready = abort_active && cell_idle && cons_index != abort_index && can_reserve;
  wire cmp_unread = !slot_ready;

  // A record leaves its slot when it moves into the edge register, which
  // takes the next one in the cycle the arbiter takes the last. The fields
  // load whenever the register is free, so that the late reservation of an
  // unread entry only sets the request.
  reg cmp_req_reg;
  wire cmp_miss_now;
  wire cmp_free = !cmp_req_reg || cmp_ack;
  wire cmp_load = (slot_ready || unread_ready) && cmp_free;
  wire cmp_take_slot = cmp_load && slot_ready;

  // Search results, registered as they enter
  reg racc_valid_reg;
  reg [`DL_JOB_W-1:0] racc_job_reg;
  reg [`DL_ITERS_W-1:0] racc_iters_reg;
  reg racc_degraded_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      racc_valid_reg <= 1'b0;
      racc_job_reg <= {`DL_JOB_W{1'b0}};
      racc_iters_reg <= {`DL_ITERS_W{1'b0}};
      racc_degraded_reg <= 1'b0;
    end else begin
      racc_valid_reg <= racc_valid;
      racc_job_reg <= racc_job;
      racc_iters_reg <= racc_iters;
      racc_degraded_reg <= racc_degraded;
    end
  end

  // A slot without a completion retires as soon as it is done
  wire drop0 = slot_drop[0];
  wire drop1 = slot_drop[1];

  // Read request, one kind at a time
  // A fetch needs a free descriptor buffer and the H and noise reads need
  // the job that holds it, so the fields follow the buffer alone. The
  // reservation, which arrives late from the ring ports, then only decides
  // whether the request is valid.
  wire rq_next_valid = want_fetch || want_h || want_noise;
  reg rq_next_urgent;
  reg [`DL_DEST_W-1:0] rq_next_dest;
  reg [`DL_ADDR_W-1:0] rq_next_addr;
  reg [`DL_BEATS_W-1:0] rq_next_beats;
  reg [`DL_JOB_W-1:0] rq_next_job;

  always @(*) begin
    rq_next_urgent = cell_idle;
    rq_next_dest = `DL_RD_DESC;
    rq_next_addr = cons_addr;
    rq_next_beats = ONE_BEAT;
    rq_next_job = {cell_index_reg, free_slot};
    if (want_h) begin
      rq_next_urgent = slot_urgent[admit_slot_reg] && h_first;
      rq_next_dest = `DL_RD_HSTORE;
      rq_next_addr = h_addr;
      rq_next_beats = h_beats;
      rq_next_job = admit_job;
    end else if (admit_live) begin
      rq_next_urgent = 1'b0;
      rq_next_dest = `DL_RD_NOISE;
      rq_next_addr = noise_addr;
      rq_next_beats = noise_beats;
      rq_next_job = admit_job;
    end
  end

  // Read request at the cell's edge
  // A read is issued, as far as the cell is concerned, when it moves into the
  // edge register, and the register holds it until the arbiter grants it. A
  // kill in between is left to dl_dma, which issues no burst of a killed job
  // and still returns the command's status.
  reg rq_valid_reg;
  reg rq_urgent_reg;
  reg [`DL_DEST_W-1:0] rq_dest_reg;
  reg [`DL_ADDR_W-1:0] rq_addr_reg;
  reg [`DL_BEATS_W-1:0] rq_beats_reg;
  reg [`DL_JOB_W-1:0] rq_job_reg;
  reg rq_entry_reg;

  wire rq_free = !rq_valid_reg || rq_grant;
  wire grant_fetch = rq_free && want_fetch;
  wire grant_h = rq_free && want_h;
  wire grant_noise = rq_free && !want_h && want_noise;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg <= 1'b0;
      rq_urgent_reg <= 1'b0;
      rq_dest_reg <= `DL_RD_DESC;
      rq_addr_reg <= {`DL_ADDR_W{1'b0}};
      rq_beats_reg <= {`DL_BEATS_W{1'b0}};
      rq_job_reg <= {`DL_JOB_W{1'b0}};
      rq_entry_reg <= 1'b0;
    end else if (rq_free) begin
      rq_valid_reg <= rq_next_valid;
      rq_urgent_reg <= rq_next_urgent;
      rq_dest_reg <= rq_next_dest;
      rq_addr_reg <= rq_next_addr;
      rq_beats_reg <= rq_next_beats;
      rq_job_reg <= rq_next_job;
      rq_entry_reg <= admit_fill_entry;
    end
  end

  // Descriptor ring, aborts and doorbell records
  wire retire_drop = drop0 || drop1;
  wire cons_step_unread = cmp_load && !slot_ready;

  dl_jobq_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .now(now_reg),
      .abort_start(abort_start),
      .doorbell(doorbell),
      .dring_clear(dring_clear),
      .halted(halted),
      .dring_size(dring_size_reg),
      .dring_prod(dring_prod),
      .cring_size(cring_size),
      .cring_cons(cring_cons),
      .cring_prod(cring_prod),
      .cell_idle(cell_idle),
      .grant_fetch(grant_fetch),
      .desc_status(rds_desc),
      .desc_error(rds_error_reg),
      .desc_err_window(rds_err_window_reg),
      .desc_err_addr(slot_desc_addr[rds_job_reg[0]]),
      .unread_taken(cons_step_unread),
      .retire_valid(retire_valid),
      .retire_failed(retire_failed),
      .retire_drop(retire_drop),
      .cons_index(cons_index),
      .reserved_count(reserved_count),
      .can_reserve(can_reserve),
      .posted(posted),
      .posted_any(posted_any),
      .reading(dring_reading),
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

  // Completion order and deadline miss report
  // A slot, the record at the cell's edge and the record in the arbiter can
  // miss in the same cycle, and the report takes one miss per cycle, so the
  // others wait. The arbiter's miss comes from a register of the parent and
  // goes into the count without a flop of ours, which keeps its report only
  // one cycle behind the others.
  wire [MISS_OWED_W-1:0] miss_count = miss_owed_reg +
      {{(MISS_OWED_W - 1) {1'b0}}, slot_miss_now[0] || slot_miss_now[1]} +
      {{(MISS_OWED_W - 1) {1'b0}}, cmp_miss_now} + {{(MISS_OWED_W - 1) {1'b0}}, cmp_missed};
  wire miss_report = miss_count != {MISS_OWED_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg  <= 1'b0;
      dlmiss_reg <= 1'b0;
      miss_owed_reg <= {MISS_OWED_W{1'b0}};
    end else begin
      dlmiss_reg <= miss_report;
      miss_owed_reg <= miss_count - {{(MISS_OWED_W - 1) {1'b0}}, miss_report};

      if (grant_fetch && cell_idle) begin
        older_reg <= free_slot;
      end else if (cmp_take_slot) begin
        older_reg <= !cmp_slot_sel;
      end else if (drop0 && older_reg == 1'b0) begin
        older_reg <= 1'b1;
      end else if (drop1 && older_reg == 1'b1) begin
        older_reg <= 1'b0;
      end
    end
  end

  // Job slots
  generate
    for (slot = 0; slot < `DL_CELL_SLOTS; slot = slot + 1) begin : g_slot
      localparam [0:0] SLOT_INDEX = slot;

      // Slot 1 counts its deadline miss a cycle behind slot 0
      wire miss_block = SLOT_INDEX == 1'b1 && slot_miss_now[0];

      dl_jobq_slot #(
          .STATE_W(JOB_STATE_W)
      ) u_slot (
          .clk(clk),
          .rst_n(rst_n),
          .cell_index(cell_index_reg),
          .slot_index(SLOT_INDEX),
          .now(now_reg),
          .doorbell_time(doorbell_time),
          .abort_on_deadline(abort_on_deadline),
          .abort_start(abort_start),
          .deadline_default(deadline_default),
          .start(grant_fetch && free_slot == SLOT_INDEX),
          .start_urgent(cell_idle),
          .start_addr(cons_addr),
          .desc_tag(desc_reg[`DL_DESC_TAG]),
          .desc_slot(desc_reg[`DL_DESC_SLOT]),
          .desc_deadline(desc_reg[`DL_DESC_DEADLINE]),
          .abort_now(abort_now),
          .rds_valid(rds_valid_reg),
          .rds_job(rds_job_reg),
          .rds_dest(rds_dest_reg),
          .rds_error(rds_error_reg),
          .rds_err_addr(rds_err_addr_reg),
          .rds_err_window(rds_err_window_reg),
          .chk_done(chk_done && admit_slot_reg == SLOT_INDEX),
          .chk_status(chk_status),
          .chk_ok(chk_ok),
          .chk_code(chk_code),
          .chk_err_addr(chk_err_addr),
          .admit_end(blk_taken && blk_last),
          .turn_taken(turn_taken && admit_slot_reg == SLOT_INDEX),
          .tile_taken(tile_taken && tile_slot == SLOT_INDEX),
          .job_held(job_held[slot]),
          .h_reading(h_reading[slot]),
          .noise_reading(noise_reading[slot]),
          .turn_done_valid(turn_done_valid),
          .turn_done_job(turn_done_job),
          .turn_done_error(turn_done_error),
          .turn_done_err_addr(turn_done_err_addr),
          .turn_done_err_window(turn_done_err_window),
          .turn_done_res(turn_done_res_reg),
          .chan_singular_valid(chan_singular_valid),
          .chan_singular_job(chan_singular_job),
          .racc_valid(racc_valid_reg),
          .racc_job(racc_job_reg),
          .racc_iters(racc_iters_reg),
          .racc_degraded(racc_degraded_reg),
          .kill_ack(kill_ack[slot]),
          .completion_taken(cmp_take_slot && cmp_slot_sel == SLOT_INDEX),
          .miss_block(miss_block),
          .retire_valid(retire_valid),
          .retire_failed(retire_failed),
          .state(slot_state[slot]),
          .killed(slot_killed[slot]),
          .kill_now(slot_kill_now[slot]),
          .kill_pending(slot_kill_pending[slot]),
          .no_completion(slot_no_completion[slot]),
          .urgent(slot_urgent[slot]),
          .miss_now(slot_miss_now[slot]),
          .drop(slot_drop[slot]),
          .desc_addr(slot_desc_addr[slot]),
          .rec_missed(rec_missed[slot]),
          .rec_singular(rec_singular[slot]),
          .rec_status(rec_status[slot]),
          .rec_code(rec_code[slot]),
          .rec_err_addr(rec_err_addr[slot]),
          .rec_tag(rec_tag[slot]),
          .rec_slot(rec_slot[slot]),
          .rec_res(rec_res[slot]),
          .rec_iters(rec_iters[slot]),
          .rec_degraded(rec_degraded[slot]),
          .rec_age(rec_age[slot]),
          .rec_deadline(rec_deadline[slot])
      );
    end
  endgenerate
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
    slot_killed[1] || slot_kill_now[1], slot_killed[0] || slot_kill_now[0]
  };
  wire admit_setup = check_pass && !slot_kill_now[admit_slot_reg];
  wire admit_kill = slot_kill_now[admit_slot_reg] && slot_state[admit_slot_reg] == JOB_ADMIT;

  // A job leaves admission when its last block goes to dl_chan, which can be
  // before its last tiles are admitted. Those tiles must not count for the
  // next job, so we match them by slot.
  wire admit_tile_taken = tile_taken && tile_slot == admit_slot_reg;

  dl_jobq_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .cell_index(cell_index_reg),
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
      .h_fill_entry(admit_fill_entry),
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
      .turn_ntiles(admit_ntiles),
      .turn_block0(admit_block0),
      .turn_nblocks(admit_nblocks),
      .turn_llr_bytes(admit_llr_bytes),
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
      .blk_ready(admit_blk_ready),
      .blk_block(blk_block),
      .blk_noise(admit_blk_noise),
      .blk_last(blk_last),
      .blk_taken(blk_taken)
  );

  // Check, turn and block requests at the cell's edge
  // Each holds the request of the cycle before. A request is dropped for a
  // cycle after an event that can end it or change its fields (its own take
  // or a kill of the admitting job), so that the parent never takes a request
  // whose state has moved on. The IQ address of a turn is a register of its
  // own and goes out as it is.
  wire admit_kill_now = slot_kill_now[admit_slot_reg];
  wire chk_now = slot_state[admit_slot_reg] == JOB_CHECK && !slot_killed[admit_slot_reg];

  reg chk_req_reg;
  reg turn_req_reg;
  reg turn_urgent_reg;
  reg [`DL_TURN_TILES_W-1:0] turn_ntiles_reg;
  reg [`DL_PRB_W-1:0] turn_block0_reg;
  reg [`DL_TURN_TILES_W-1:0] turn_nblocks_reg;
  reg [`DL_LLR_BYTES_W-1:0] turn_llr_bytes_reg;
  reg blk_ready_reg;
  reg [`DL_NOISE_W-1:0] blk_noise_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_req_reg <= 1'b0;
      turn_req_reg <= 1'b0;
      turn_urgent_reg <= 1'b0;
      turn_ntiles_reg <= {`DL_TURN_TILES_W{1'b0}};
      turn_block0_reg <= {`DL_PRB_W{1'b0}};
      turn_nblocks_reg <= {`DL_TURN_TILES_W{1'b0}};
      turn_llr_bytes_reg <= {`DL_LLR_BYTES_W{1'b0}};
      blk_ready_reg <= 1'b0;
      blk_noise_reg <= {`DL_NOISE_W{1'b0}};
    end else begin
      chk_req_reg <= chk_now && !chk_mine && !admit_kill_now;

      turn_req_reg <= admit_turn_req && !turn_taken && !admit_kill_now;
      turn_urgent_reg <= slot_urgent[admit_slot_reg] && turn_prb0 == {`DL_PRB_W{1'b0}};
      turn_ntiles_reg <= admit_ntiles;
      turn_block0_reg <= admit_block0;
      turn_nblocks_reg <= admit_nblocks;
      turn_llr_bytes_reg <= admit_llr_bytes;

      blk_ready_reg <= admit_blk_ready && !blk_taken && !admit_kill_now;
      blk_noise_reg <= admit_blk_noise;
    end
  end

  // Completion record at the cell's edge
  // The record holds the age it had in the slot and counts on while it waits
  // for the arbiter. Its deadline still runs meanwhile, so a record whose age
  // reaches the deadline before the arbiter takes it is flagged and counted as
  // a miss, as it would have been in the slot. The job has finished by then,
  // so the miss kills nothing and the status stays, with or without
  // abort_on_deadline. The arbiter applies the same rule to the record it
  // holds for dl_cmpl and reports its misses back on cmp_missed.
  reg [`DL_JOB_W-1:0] cmp_job_reg;
  reg [`DL_STATUS_W-1:0] cmp_status_reg;
  reg [`DL_CODE_W-1:0] cmp_code_reg;
  reg [`DL_FLAGS_W-1:0] cmp_flags_reg;
  reg [`DL_REC_TAG_W-1:0] cmp_tag_reg;
  reg [`DL_REC_SLOT_W-1:0] cmp_slot_reg;
  reg [`DL_REC_WORD_W-1:0] cmp_res_reg;
  reg [`DL_REC_WORD_W-1:0] cmp_iters_reg;
  reg [`DL_REC_WORD_W-1:0] cmp_degraded_reg;
  reg [`DL_COUNTER_W-1:0] cmp_age_reg;
  reg [`DL_ADDR_W-1:0] cmp_err_addr_reg;
  reg [`DL_DEADLINE_W-1:0] cmp_deadline_reg;

  wire cmp_age_full = cmp_age_reg == {`DL_COUNTER_W{1'b1}};
  assign cmp_miss_now = cmp_req_reg && !cmp_ack && cmp_deadline_reg != {`DL_DEADLINE_W{1'b0}} &&
      cmp_age_reg >= cmp_deadline_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_req_reg <= 1'b0;
      cmp_job_reg <= {`DL_JOB_W{1'b0}};
      cmp_status_reg <= {`DL_STATUS_W{1'b0}};
      cmp_code_reg <= {`DL_CODE_W{1'b0}};
      cmp_flags_reg <= {`DL_FLAGS_W{1'b0}};
      cmp_tag_reg <= {`DL_REC_TAG_W{1'b0}};
      cmp_slot_reg <= {`DL_REC_SLOT_W{1'b0}};
      cmp_res_reg <= {`DL_REC_WORD_W{1'b0}};
      cmp_iters_reg <= {`DL_REC_WORD_W{1'b0}};
      cmp_degraded_reg <= {`DL_REC_WORD_W{1'b0}};
      cmp_age_reg <= {`DL_COUNTER_W{1'b0}};
      cmp_err_addr_reg <= {`DL_ADDR_W{1'b0}};
      cmp_deadline_reg <= {`DL_DEADLINE_W{1'b0}};
    end else if (cmp_free) begin
      cmp_req_reg <= slot_ready || unread_ready;
      cmp_job_reg <= {cell_index_reg, cmp_slot_sel};
      cmp_status_reg <= cmp_unread ? `DL_ST_ABORTED : rec_status[cmp_slot_sel];
      cmp_code_reg <= cmp_unread ? CODE_ABORT_UNREAD : rec_code[cmp_slot_sel];
      cmp_flags_reg <= cmp_unread ? {`DL_FLAGS_W{1'b0}} :
          {{(`DL_FLAGS_W - FLAG_BITS) {1'b0}}, rec_singular[cmp_slot_sel], rec_missed[cmp_slot_sel]};
      cmp_tag_reg <= cmp_unread ? {`DL_REC_TAG_W{1'b0}} : rec_tag[cmp_slot_sel];
      cmp_slot_reg <= cmp_unread ? {`DL_REC_SLOT_W{1'b0}} : rec_slot[cmp_slot_sel];
      cmp_res_reg <= cmp_unread ? {`DL_REC_WORD_W{1'b0}} : rec_res[cmp_slot_sel];
      cmp_iters_reg <= cmp_unread ? {`DL_REC_WORD_W{1'b0}} : rec_iters[cmp_slot_sel];
      cmp_degraded_reg <= cmp_unread ? {`DL_REC_WORD_W{1'b0}} : rec_degraded[cmp_slot_sel];
      cmp_age_reg <= cmp_unread ? now_reg - doorbell_time : rec_age[cmp_slot_sel];
      cmp_err_addr_reg <= cmp_unread ? cons_addr : rec_err_addr[cmp_slot_sel];
      cmp_deadline_reg <= cmp_unread ? {`DL_DEADLINE_W{1'b0}} : rec_deadline[cmp_slot_sel];
    end else begin
      if (!cmp_age_full) begin
        cmp_age_reg <= cmp_age_reg + 1'b1;
      end
      if (cmp_miss_now) begin
        cmp_flags_reg[FLAG_MISSED] <= 1'b1;
        cmp_deadline_reg <= {`DL_DEADLINE_W{1'b0}};
      end
    end
  end

  // Outputs
  assign dring_cons = cons_index;
  assign busy = !cell_idle || reserved_count != {IW{1'b0}} || abort_active;
  assign aborting = abort_active;
  assign dlmiss = dlmiss_reg;

  assign rq_valid = rq_valid_reg;
  assign rq_urgent = rq_urgent_reg;
  assign rq_dest = rq_dest_reg;
  assign rq_addr = rq_addr_reg;
  assign rq_beats = rq_beats_reg;
  assign rq_job = rq_job_reg;
  assign h_fill_entry = rq_entry_reg;

  assign chk_req = chk_req_reg;
  assign desc = desc_reg;

  assign turn_req = turn_req_reg;
  assign turn_urgent = turn_urgent_reg;
  assign turn_job = admit_job;
  assign turn_ntiles = turn_ntiles_reg;
  assign turn_block0 = turn_block0_reg;
  assign turn_nblocks = turn_nblocks_reg;
  assign turn_llr_bytes = turn_llr_bytes_reg;

  assign blk_ready = blk_ready_reg;
  assign blk_noise = blk_noise_reg;

  assign job_killed = {slot_killed[1], slot_killed[0]};

  assign kill_req = {slot_kill_pending[1], slot_kill_pending[0]};

  assign cmp_req = cmp_req_reg;
  assign cmp_job = cmp_job_reg;
  assign cmp_status = cmp_status_reg;
  assign cmp_code = cmp_code_reg;
  assign cmp_flags = cmp_flags_reg;
  assign cmp_tag = cmp_tag_reg;
  assign cmp_slot = cmp_slot_reg;
  assign cmp_res = cmp_res_reg;
  assign cmp_iters = cmp_iters_reg;
  assign cmp_degraded = cmp_degraded_reg;
  assign cmp_age = cmp_age_reg;
  assign cmp_deadline = cmp_deadline_reg;
  assign cmp_err_addr = cmp_err_addr_reg;

  assign in_flight = !cell_idle;

endmodule
