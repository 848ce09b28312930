// Job queue: descriptor rings, validation, turn and tile admission, kills
//
// Each cell runs its own ring and job slots in dl_jobq_cell, and dl_jobq_arb
// takes the cells' read commands, completions, ring errors and kills in turn.
// Here we share the validator and the turn scheduler, and dl_jobq_seq drives
// the turn and tile ports to dl_tile. Blocks go to dl_chan strictly in the
// order their first tiles were admitted, because dl_mf pairs tiles with
// blocks in that order.

`include "dl_defs.vh"

module dl_jobq #(
    parameter N_STREAMS         = 32,
    parameter N_LAYERS          = 16,
    parameter N_ENGINES         = 4
) (
    input wire clk,
    input wire rst_n,

    // Cell contexts from dl_regs
    input wire                                 global_enable,
    input wire [               `DL_NCELLS-1:0] cell_enable,
    input wire [               `DL_NCELLS-1:0] cell_abort_on_deadline,
    input wire [               `DL_NCELLS-1:0] cell_abort_start,
    input wire [               `DL_NCELLS-1:0] cell_doorbell,
    input wire [               `DL_NCELLS-1:0] cell_dring_clear,
    input wire [               `DL_NCELLS-1:0] cell_halted,
    input wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_win_base,
    input wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_win_limit,
    input wire [  `DL_NCELLS*`DL_WEIGHT_W-1:0] cell_weight,
    input wire [`DL_NCELLS*`DL_DEADLINE_W-1:0] cell_deadline,
    input wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_dring_base,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_size,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_prod,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_size,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_cons,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_prod,

    output wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_cons,
    output wire [               `DL_NCELLS-1:0] cell_dring_reading,
    output wire [               `DL_NCELLS-1:0] cell_busy,
    output wire [               `DL_NCELLS-1:0] cell_aborting,
    output wire [               `DL_NCELLS-1:0] irq_dlmiss_set,
    output wire                                 jobq_err_valid,
    output wire [               `DL_CELL_W-1:0] jobq_err_cell,
    output wire [               `DL_CODE_W-1:0] jobq_err_code,
    output wire [               `DL_ADDR_W-1:0] jobq_err_addr,

    // Read commands to dl_dma
    output wire                        rdc_valid,
    input  wire                        rdc_ready,
    output wire [      `DL_ADDR_W-1:0] rdc_addr,
    output wire [     `DL_BEATS_W-1:0] rdc_beats,
    output wire [      `DL_DEST_W-1:0] rdc_dest,
    output wire [`DL_DEST_INDEX_W-1:0] rdc_dest_index,
    output wire [       `DL_JOB_W-1:0] rdc_job,
    output wire [      `DL_CELL_W-1:0] rdc_cell,
    output wire                        rdc_urgent,
    output wire [      `DL_ADDR_W-1:0] rdc_win_base,
    output wire [      `DL_ADDR_W-1:0] rdc_win_limit,

    // Read data and status from dl_dma
    input wire                        rdd_valid,
    input wire [      `DL_DEST_W-1:0] rdd_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    input wire [     `DL_BEATS_W-1:0] rdd_beat,
    input wire [      `DL_DATA_W-1:0] rdd_data,
    input wire [       `DL_JOB_W-1:0] rdd_job,
    input wire                        rds_valid,
    input wire [       `DL_JOB_W-1:0] rds_job,
    input wire [      `DL_DEST_W-1:0] rds_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rds_dest_index,
    input wire                        rds_error,
    input wire [      `DL_ADDR_W-1:0] rds_err_addr,
    input wire                        rds_err_window,

    // Turn reservation to dl_tile
    output wire                        turn_valid,
    input  wire                        turn_ready,
    output wire [       `DL_JOB_W-1:0] turn_job,
    output wire [      `DL_CELL_W-1:0] turn_cell,
    output wire [`DL_TURN_TILES_W-1:0] turn_ntiles,
    output wire [       `DL_PRB_W-1:0] turn_prb0,
    output wire [       `DL_PRB_W-1:0] turn_block0,
    output wire [`DL_TURN_TILES_W-1:0] turn_nblocks,
    output wire [ `DL_LLR_BYTES_W-1:0] turn_llr_bytes,
    output wire [    `DL_LAYERS_W-1:0] turn_layers,
    output wire [    `DL_QM_VEC_W-1:0] turn_qm,
    output wire [   `DL_SYMBOLS_W-1:0] turn_symbols,
    output wire [       `DL_PRB_W-1:0] turn_prb_count,
    output wire [      `DL_ADDR_W-1:0] turn_llr_addr,
    output wire [    `DL_STRIDE_W-1:0] turn_llr_stride,
    output wire [      `DL_ADDR_W-1:0] turn_sinr_addr,
    output wire [      `DL_ADDR_W-1:0] turn_win_base,
    output wire [      `DL_ADDR_W-1:0] turn_win_limit,

    // Tile admission to dl_tile
    output wire                     tile_valid,
    input  wire                     tile_ready,
    output wire [    `DL_JOB_W-1:0] tile_job,
    output wire [   `DL_CELL_W-1:0] tile_cell,
    output wire [   `DL_ADDR_W-1:0] tile_iq_addr,
    output wire [  `DL_BEATS_W-1:0] tile_beats,
    output wire [`DL_STREAMS_W-1:0] tile_streams,
    output wire [`DL_SYMBOLS_W-1:0] tile_symbols,
    output wire                     tile_first_of_block,
    output wire                     tile_last_of_block,

    // Block start to dl_chan
    output wire                         blk_valid,
    input  wire                         blk_ready,
    output wire [        `DL_JOB_W-1:0] blk_job,
    output wire [       `DL_CELL_W-1:0] blk_cell,
    output wire [     `DL_LAYERS_W-1:0] blk_layers,
    output wire [    `DL_STREAMS_W-1:0] blk_streams,
    output wire [     `DL_QM_VEC_W-1:0] blk_qm,
    output wire [ `DL_LAYER_MASK_W-1:0] blk_tp,
    output wire                         blk_mode,
    output wire [        `DL_CAP_W-1:0] blk_cap,
    output wire [     `DL_BUDGET_W-1:0] blk_budget,
    output wire [      `DL_NOISE_W-1:0] blk_noise,
    output wire [     `DL_HENTRY_W-1:0] blk_hentry,
    output wire [`DL_BLOCK_TILES_W-1:0] blk_ntiles,
    output wire [        `DL_PRB_W-1:0] blk_block,

    // Turn results and H-store release
    input  wire                      turn_done_valid,
    input  wire [     `DL_JOB_W-1:0] turn_done_job,
    input  wire                      turn_done_error,
    input  wire [    `DL_ADDR_W-1:0] turn_done_err_addr,
    input  wire                      turn_done_err_window,
    input  wire [`DL_TURN_RES_W-1:0] turn_done_res,
    input  wire                      hdone_valid,
    input  wire [  `DL_HENTRY_W-1:0] hdone_hentry,
    output wire [    `DL_NCELLS-1:0] h_use_entry,

    // Bank commits of dl_chan, one per block it started
    input wire                 blk_done_valid,
    input wire [`DL_JOB_W-1:0] blk_done_job,

    // Kill broadcast
    output wire                 kill_valid,
    output wire [`DL_JOB_W-1:0] kill_job,

    // Completions to dl_cmpl
    output wire                      cmp_valid,
    input  wire                      cmp_ready,
    output wire [     `DL_JOB_W-1:0] cmp_job,
    output wire [    `DL_CELL_W-1:0] cmp_cell,
    output wire [  `DL_STATUS_W-1:0] cmp_status,
    output wire [    `DL_CODE_W-1:0] cmp_code,
    output wire [   `DL_FLAGS_W-1:0] cmp_flags,
    output wire [ `DL_REC_TAG_W-1:0] cmp_tag,
    output wire [`DL_REC_SLOT_W-1:0] cmp_slot,
    output wire [`DL_REC_WORD_W-1:0] cmp_res,
    output wire [`DL_REC_WORD_W-1:0] cmp_iters,
    output wire [`DL_REC_WORD_W-1:0] cmp_degraded,
    output wire [ `DL_COUNTER_W-1:0] cmp_age,
    output wire [    `DL_ADDR_W-1:0] cmp_err_addr,
    input  wire                      retire_valid,
    input  wire [    `DL_CELL_W-1:0] retire_cell,
    input  wire                      retire_failed,

    // Singular blocks from dl_chan and REs leaving the search
    input wire                   chan_singular_valid,
    input wire [  `DL_JOB_W-1:0] chan_singular_job,
    input wire                   racc_valid,
    input wire [  `DL_JOB_W-1:0] racc_job,
    input wire [`DL_ITERS_W-1:0] racc_iters,
    input wire                   racc_degraded,

    output wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles
);

  localparam NCELLS = `DL_NCELLS;
  localparam NJOBS = `DL_NJOBS;
  localparam IW = `DL_RING_IDX_W;
  localparam AW = `DL_ADDR_W;

  // dl_chan's back-to-back block time at the two built sizes, charged per block.
  // It follows N_LAYERS here, so that a unit run at either size charges what
  // the top of that size does.
  localparam CHAN_BLOCK_CYCLES = (N_LAYERS > 4) ? 391 : 101;
  genvar c;

  reg [`DL_COUNTER_W-1:0] now_reg;

  // Cell outputs
  wire [NCELLS-1:0] h_fill_entry;
  wire [NCELLS-1:0] rq_valid;
  wire [NCELLS-1:0] rq_urgent;
  wire [NCELLS*`DL_DEST_W-1:0] cell_rq_dest;
  wire [NCELLS*AW-1:0] cell_rq_addr;
  wire [NCELLS*`DL_BEATS_W-1:0] cell_rq_beats;
  wire [NCELLS*`DL_JOB_W-1:0] cell_rq_job;
  wire [NCELLS-1:0] chk_req;
  wire [`DL_DATA_W-1:0] cell_desc[0:NCELLS-1];
  wire [NCELLS-1:0] turn_req;
  wire [NCELLS-1:0] turn_urgent;
  wire [`DL_JOB_W-1:0] c_turn_job[0:NCELLS-1];
  wire [`DL_PRB_W-1:0] c_turn_prb0[0:NCELLS-1];
  wire [`DL_TURN_TILES_W-1:0] c_turn_ntiles[0:NCELLS-1];
  wire [`DL_PRB_W-1:0] c_turn_block0[0:NCELLS-1];
  wire [`DL_TURN_TILES_W-1:0] c_turn_nblocks[0:NCELLS-1];
  wire [`DL_LLR_BYTES_W-1:0] c_turn_llr_bytes[0:NCELLS-1];
  wire [AW-1:0] c_turn_iq_addr[0:NCELLS-1];
  wire [`DL_TILE_STRIDE_W-1:0] c_turn_tile_stride[0:NCELLS-1];
  wire [`DL_BEATS_W-1:0] c_turn_tile_beats[0:NCELLS-1];
  wire [`DL_CHBLK_W-1:0] c_turn_chblk[0:NCELLS-1];
  wire [`DL_PRB_W-1:0] c_prb_count[0:NCELLS-1];
  wire [`DL_LAYERS_W-1:0] c_layers[0:NCELLS-1];
  wire [`DL_STREAMS_W-1:0] c_streams[0:NCELLS-1];
  wire [`DL_SYMBOLS_W-1:0] c_symbols[0:NCELLS-1];
  wire [`DL_QM_VEC_W-1:0] c_qm[0:NCELLS-1];
  wire [`DL_LAYER_MASK_W-1:0] c_tp[0:NCELLS-1];
  wire [NCELLS-1:0] c_mode;
  wire [`DL_CAP_W-1:0] c_cap[0:NCELLS-1];
  wire [`DL_BUDGET_W-1:0] c_budget[0:NCELLS-1];
  wire [AW-1:0] c_llr_addr[0:NCELLS-1];
  wire [`DL_STRIDE_W-1:0] c_llr_stride[0:NCELLS-1];
  wire [AW-1:0] c_sinr_addr[0:NCELLS-1];
  wire [NCELLS-1:0] c_blk_ready;
  wire [`DL_PRB_W-1:0] c_blk_block[0:NCELLS-1];
  wire [`DL_NOISE_W-1:0] c_blk_noise[0:NCELLS-1];
  wire [NJOBS-1:0] job_killed;
  wire [NJOBS-1:0] kill_req;
  wire [NCELLS-1:0] cmp_req;
  wire [NCELLS*`DL_JOB_W-1:0] cell_cmp_job;
  wire [NCELLS*`DL_STATUS_W-1:0] cell_cmp_status;
  wire [NCELLS*`DL_CODE_W-1:0] cell_cmp_code;
  wire [NCELLS*`DL_FLAGS_W-1:0] cell_cmp_flags;
  wire [NCELLS*`DL_REC_TAG_W-1:0] cell_cmp_tag;
  wire [NCELLS*`DL_REC_SLOT_W-1:0] cell_cmp_slot;
  wire [NCELLS*`DL_REC_WORD_W-1:0] cell_cmp_res;
  wire [NCELLS*`DL_REC_WORD_W-1:0] cell_cmp_iters;
  wire [NCELLS*`DL_REC_WORD_W-1:0] cell_cmp_degraded;
  wire [NCELLS*`DL_COUNTER_W-1:0] cell_cmp_age;
  wire [NCELLS*`DL_DEADLINE_W-1:0] cell_cmp_deadline;
  wire [NCELLS*AW-1:0] cell_cmp_err_addr;
  wire [NCELLS-1:0] err_req;
  wire [NCELLS-1:0] in_flight;
  wire [NCELLS*`DL_CODE_W-1:0] cell_err_code;
  wire [NCELLS*AW-1:0] cell_err_addr;

  // Grants back to the cells
  wire [NCELLS-1:0] rq_grant;
  wire [NCELLS-1:0] cmp_ack;
  wire [NCELLS-1:0] cmp_missed;
  wire [NCELLS-1:0] err_ack;
  wire [NJOBS-1:0] kill_ack;
  wire [NCELLS-1:0] turn_taken;
  wire [NCELLS-1:0] tile_taken;
  wire tile_taken_slot;
  wire [NCELLS-1:0] blk_taken;
  wire [NJOBS-1:0] job_held;

  // Block commits, registered as they enter
  reg blk_done_valid_reg;
  reg [`DL_JOB_W-1:0] blk_done_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      blk_done_valid_reg <= 1'b0;
      blk_done_job_reg   <= {`DL_JOB_W{1'b0}};
    end else begin
      blk_done_valid_reg <= blk_done_valid;
      blk_done_job_reg   <= blk_done_job;
    end
  end

  // Validator
  wire check_ready;
  wire check_done;
  wire [`DL_CELL_W-1:0] check_done_cell;
  wire [`DL_STATUS_W-1:0] check_status;
  wire [`DL_CODE_W-1:0] check_code;
  wire [AW-1:0] check_err_addr;
  wire [`DL_TILE_KIB_W-1:0] check_tile_kib;
  wire [`DL_BEATS_W-1:0] check_tile_beats;
  wire [`DL_H_BEATS_W-1:0] check_h_beats;
  wire [`DL_BLOCK_KIB_W-1:0] check_block_kib;
  wire [`DL_PRB_W-1:0] check_nblocks;
  wire [`DL_TILE_LLR_BYTES_W-1:0] check_tile_llr_bytes;
  wire check_mode;
  reg check_start;
  reg [`DL_CELL_W-1:0] check_cell;
  reg [`DL_CELL_W-1:0] check_pointer_reg;

  wire [NCELLS-1:0] check_done_hit = {{(NCELLS - 1) {1'b0}}, check_done} << check_done_cell;

  // The status compare is made here, ahead of the cells' input budget
  wire check_ok = check_status == `DL_ST_OK;
  wire [NCELLS-1:0] retire_hit = {{(NCELLS - 1) {1'b0}}, retire_valid} << retire_cell;

  generate
    for (c = 0; c < NCELLS; c = c + 1) begin : g_cell
      // The index is a port tied to a constant, not a parameter, so that the
      // eight cells are one module and can be hardened as one block.
      localparam [`DL_CELL_W-1:0] CELL_INDEX = c;

      dl_jobq_cell u_cell (
          .clk(clk),
          .rst_n(rst_n),
          .cell_index(CELL_INDEX),
          .now(now_reg),
          .global_enable(global_enable),
          .enable(cell_enable[c]),
          .abort_on_deadline(cell_abort_on_deadline[c]),
          .abort_start(cell_abort_start[c]),
          .doorbell(cell_doorbell[c]),
          .dring_clear(cell_dring_clear[c]),
          .halted(cell_halted[c]),
          .deadline_default(cell_deadline[c*`DL_DEADLINE_W+:`DL_DEADLINE_W]),
          .dring_base(cell_dring_base[c*AW+:AW]),
          .dring_size(cell_dring_size[c*IW+:IW]),
          .dring_prod(cell_dring_prod[c*IW+:IW]),
          .cring_size(cell_cring_size[c*IW+:IW]),
          .cring_cons(cell_cring_cons[c*IW+:IW]),
          .cring_prod(cell_cring_prod[c*IW+:IW]),
          .dring_cons(cell_dring_cons[c*IW+:IW]),
          .dring_reading(cell_dring_reading[c]),
          .busy(cell_busy[c]),
          .aborting(cell_aborting[c]),
          .dlmiss(irq_dlmiss_set[c]),
          .rq_valid(rq_valid[c]),
          .rq_urgent(rq_urgent[c]),
          .rq_dest(cell_rq_dest[c*`DL_DEST_W+:`DL_DEST_W]),
          .rq_addr(cell_rq_addr[c*AW+:AW]),
          .rq_beats(cell_rq_beats[c*`DL_BEATS_W+:`DL_BEATS_W]),
          .rq_job(cell_rq_job[c*`DL_JOB_W+:`DL_JOB_W]),
          .rq_grant(rq_grant[c]),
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
          .chk_req(chk_req[c]),
          .desc(cell_desc[c]),
          .chk_done(check_done_hit[c]),
          .chk_status(check_status),
          .chk_ok(check_ok),
          .chk_code(check_code),
          .chk_err_addr(check_err_addr),
          .chk_tile_kib(check_tile_kib),
          .chk_tile_beats(check_tile_beats),
          .chk_h_beats(check_h_beats),
          .chk_block_kib(check_block_kib),
          .chk_nblocks(check_nblocks),
          .chk_tile_llr_bytes(check_tile_llr_bytes),
          .chk_mode(check_mode),
          .turn_req(turn_req[c]),
          .turn_urgent(turn_urgent[c]),
          .turn_job(c_turn_job[c]),
          .turn_prb0(c_turn_prb0[c]),
          .turn_ntiles(c_turn_ntiles[c]),
          .turn_block0(c_turn_block0[c]),
          .turn_nblocks(c_turn_nblocks[c]),
          .turn_llr_bytes(c_turn_llr_bytes[c]),
          .turn_iq_addr(c_turn_iq_addr[c]),
          .turn_tile_stride(c_turn_tile_stride[c]),
          .turn_tile_beats(c_turn_tile_beats[c]),
          .turn_chblk(c_turn_chblk[c]),
          .job_prb_count(c_prb_count[c]),
          .job_layers(c_layers[c]),
          .job_streams(c_streams[c]),
          .job_symbols(c_symbols[c]),
          .job_qm(c_qm[c]),
          .job_tp(c_tp[c]),
          .job_mode(c_mode[c]),
          .job_cap(c_cap[c]),
          .job_budget(c_budget[c]),
          .job_llr_addr(c_llr_addr[c]),
          .job_llr_stride(c_llr_stride[c]),
          .job_sinr_addr(c_sinr_addr[c]),
          .turn_taken(turn_taken[c]),
          .tile_taken(tile_taken[c]),
          .tile_slot(tile_taken_slot),
          .blk_ready(c_blk_ready[c]),
          .blk_block(c_blk_block[c]),
          .blk_noise(c_blk_noise[c]),
          .blk_taken(blk_taken[c]),
          .blk_slot(blk_job[0]),
          .blk_done(blk_done_valid_reg && blk_done_job_reg[`DL_JOB_W-1:1] == CELL_INDEX),
          .blk_done_slot(blk_done_job_reg[0]),
          .job_killed(job_killed[`DL_CELL_SLOTS*c+:`DL_CELL_SLOTS]),
          .job_held(job_held[`DL_CELL_SLOTS*c+:`DL_CELL_SLOTS]),
          .turn_done_valid(turn_done_valid),
          .turn_done_job(turn_done_job),
          .turn_done_error(turn_done_error),
          .turn_done_err_addr(turn_done_err_addr),
          .turn_done_err_window(turn_done_err_window),
          .turn_done_res(turn_done_res),
          .hdone_valid(hdone_valid),
          .hdone_hentry(hdone_hentry),
          .h_fill_entry(h_fill_entry[c]),
          .h_use_entry(h_use_entry[c]),
          .kill_req(kill_req[`DL_CELL_SLOTS*c+:`DL_CELL_SLOTS]),
          .kill_ack(kill_ack[`DL_CELL_SLOTS*c+:`DL_CELL_SLOTS]),
          .cmp_req(cmp_req[c]),
          .cmp_job(cell_cmp_job[c*`DL_JOB_W+:`DL_JOB_W]),
          .cmp_status(cell_cmp_status[c*`DL_STATUS_W+:`DL_STATUS_W]),
          .cmp_code(cell_cmp_code[c*`DL_CODE_W+:`DL_CODE_W]),
          .cmp_flags(cell_cmp_flags[c*`DL_FLAGS_W+:`DL_FLAGS_W]),
          .cmp_tag(cell_cmp_tag[c*`DL_REC_TAG_W+:`DL_REC_TAG_W]),
          .cmp_slot(cell_cmp_slot[c*`DL_REC_SLOT_W+:`DL_REC_SLOT_W]),
          .cmp_res(cell_cmp_res[c*`DL_REC_WORD_W+:`DL_REC_WORD_W]),
          .cmp_iters(cell_cmp_iters[c*`DL_REC_WORD_W+:`DL_REC_WORD_W]),
          .cmp_degraded(cell_cmp_degraded[c*`DL_REC_WORD_W+:`DL_REC_WORD_W]),
          .cmp_age(cell_cmp_age[c*`DL_COUNTER_W+:`DL_COUNTER_W]),
          .cmp_deadline(cell_cmp_deadline[c*`DL_DEADLINE_W+:`DL_DEADLINE_W]),
          .cmp_err_addr(cell_cmp_err_addr[c*AW+:AW]),
          .cmp_ack(cmp_ack[c]),
          .cmp_missed(cmp_missed[c]),
          .retire_valid(retire_hit[c]),
          .retire_failed(retire_failed),
          .err_req(err_req[c]),
          .err_code(cell_err_code[c*`DL_CODE_W+:`DL_CODE_W]),
          .err_addr(cell_err_addr[c*AW+:AW]),
          .err_ack(err_ack[c]),
          .in_flight(in_flight[c]),
          .chan_singular_valid(chan_singular_valid),
          .chan_singular_job(chan_singular_job),
          .racc_valid(racc_valid),
          .racc_job(racc_job),
          .racc_iters(racc_iters),
          .racc_degraded(racc_degraded)
      );
    end
  endgenerate

  // Cycle count for doorbell times and ages
  always @(posedge clk) begin
    if (!rst_n) begin
      now_reg <= {`DL_COUNTER_W{1'b0}};
    end else begin
      now_reg <= now_reg + 1'b1;
    end
  end

  // Round-robin pick over the cells, requests at or after the pointer first
  function [`DL_CELL_W:0] pick;
    input [NCELLS-1:0] request;
    input [`DL_CELL_W-1:0] pointer;
    integer step;
    reg [`DL_CELL_W-1:0] index;
    begin
      pick = {1'b0, {`DL_CELL_W{1'b0}}};
      for (step = NCELLS - 1; step >= 0; step = step - 1) begin
        index = pointer + step[`DL_CELL_W-1:0];
        if (request[index]) begin
          pick = {1'b1, index};
        end
      end
    end
  endfunction

  // Validator
  wire [`DL_CELL_W:0] check_pick = pick(chk_req, check_pointer_reg);

  always @(*) begin
    check_start = check_ready && check_pick[`DL_CELL_W];
    check_cell  = check_pick[`DL_CELL_W-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_pointer_reg <= {`DL_CELL_W{1'b0}};
    end else if (check_start) begin
      check_pointer_reg <= check_cell + 1'b1;
    end
  end

  dl_jobq_check #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS (N_LAYERS)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(check_start),
      .ready(check_ready),
      .desc(cell_desc[check_cell]),
      .ring_cell(check_cell),
      .win_base(cell_win_base[check_cell*AW+:AW]),
      .win_limit(cell_win_limit[check_cell*AW+:AW]),
      .done(check_done),
      .done_cell(check_done_cell),
      .status(check_status),
      .code(check_code),
      .err_addr(check_err_addr),
      .tile_kib(check_tile_kib),
      .tile_beats(check_tile_beats),
      .h_beats(check_h_beats),
      .block_kib(check_block_kib),
      .nblocks(check_nblocks),
      .tile_llr_bytes(check_tile_llr_bytes),
      .mode(check_mode)
  );

  // Cell arbiters and the kill broadcast
  dl_jobq_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .cell_win_base(cell_win_base),
      .cell_win_limit(cell_win_limit),
      .rq_valid(rq_valid),
      .rq_urgent(rq_urgent),
      .cell_rq_dest(cell_rq_dest),
      .cell_rq_addr(cell_rq_addr),
      .cell_rq_beats(cell_rq_beats),
      .cell_rq_job(cell_rq_job),
      .h_fill_entry(h_fill_entry),
      .rq_grant(rq_grant),
      .rdc_valid(rdc_valid),
      .rdc_ready(rdc_ready),
      .rdc_addr(rdc_addr),
      .rdc_beats(rdc_beats),
      .rdc_dest(rdc_dest),
      .rdc_dest_index(rdc_dest_index),
      .rdc_job(rdc_job),
      .rdc_cell(rdc_cell),
      .rdc_urgent(rdc_urgent),
      .rdc_win_base(rdc_win_base),
      .rdc_win_limit(rdc_win_limit),
      .kill_req(kill_req),
      .kill_ack(kill_ack),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .cmp_req(cmp_req),
      .cell_cmp_job(cell_cmp_job),
      .cell_cmp_status(cell_cmp_status),
      .cell_cmp_code(cell_cmp_code),
      .cell_cmp_flags(cell_cmp_flags),
      .cell_cmp_tag(cell_cmp_tag),
      .cell_cmp_slot(cell_cmp_slot),
      .cell_cmp_res(cell_cmp_res),
      .cell_cmp_iters(cell_cmp_iters),
      .cell_cmp_degraded(cell_cmp_degraded),
      .cell_cmp_age(cell_cmp_age),
      .cell_cmp_deadline(cell_cmp_deadline),
      .cell_cmp_err_addr(cell_cmp_err_addr),
      .cmp_ack(cmp_ack),
      .cmp_missed(cmp_missed),
      .cmp_valid(cmp_valid),
      .cmp_ready(cmp_ready),
      .cmp_job(cmp_job),
      .cmp_cell(cmp_cell),
      .cmp_status(cmp_status),
      .cmp_code(cmp_code),
      .cmp_flags(cmp_flags),
      .cmp_tag(cmp_tag),
      .cmp_slot(cmp_slot),
      .cmp_res(cmp_res),
      .cmp_iters(cmp_iters),
      .cmp_degraded(cmp_degraded),
      .cmp_age(cmp_age),
      .cmp_err_addr(cmp_err_addr),
      .err_req(err_req),
      .cell_err_code(cell_err_code),
      .cell_err_addr(cell_err_addr),
      .err_ack(err_ack),
      .jobq_err_valid(jobq_err_valid),
      .jobq_err_cell(jobq_err_cell),
      .jobq_err_code(jobq_err_code),
      .jobq_err_addr(jobq_err_addr)
  );

  // Turn and tile sequencer, block order
  wire sched_pick_valid;
  wire [`DL_CELL_W-1:0] turn_pick_cell;
  wire turn_pick;
  wire seq_tile_fire = tile_valid && tile_ready;
  wire seq_fourth_cycle;
  wire [`DL_BLOCK_TILES_W-1:0] seq_block_tiles;
  wire head_valid;
  wire head_killed;
  wire [`DL_CELL_W-1:0] head_cell;
  wire [`DL_JOB_W-1:0] head_job;
  wire [`DL_PRB_W-1:0] head_block;
  wire blk_fire = blk_valid && blk_ready;

  dl_jobq_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .pick_valid(sched_pick_valid && turn_req[turn_pick_cell]),
      .pick_take(turn_pick),
      .pick_cell(turn_pick_cell),
      .pick_job(c_turn_job[turn_pick_cell]),
      .pick_ntiles(c_turn_ntiles[turn_pick_cell]),
      .pick_prb0(c_turn_prb0[turn_pick_cell]),
      .pick_block0(c_turn_block0[turn_pick_cell]),
      .pick_nblocks(c_turn_nblocks[turn_pick_cell]),
      .pick_llr_bytes(c_turn_llr_bytes[turn_pick_cell]),
      .pick_layers(c_layers[turn_pick_cell]),
      .pick_qm(c_qm[turn_pick_cell]),
      .pick_symbols(c_symbols[turn_pick_cell]),
      .pick_streams(c_streams[turn_pick_cell]),
      .pick_prb_count(c_prb_count[turn_pick_cell]),
      .pick_llr_addr(c_llr_addr[turn_pick_cell]),
      .pick_llr_stride(c_llr_stride[turn_pick_cell]),
      .pick_sinr_addr(c_sinr_addr[turn_pick_cell]),
      .pick_tile_stride(c_turn_tile_stride[turn_pick_cell]),
      .pick_tile_beats(c_turn_tile_beats[turn_pick_cell]),
      .pick_chblk(c_turn_chblk[turn_pick_cell]),
      .pick_iq_addr(c_turn_iq_addr[turn_pick_cell]),
      .pick_mode(c_mode[turn_pick_cell]),
      .pick_tp(c_tp[turn_pick_cell]),
      .job_killed(job_killed),
      .turn_valid(turn_valid),
      .turn_ready(turn_ready),
      .turn_job(turn_job),
      .turn_cell(turn_cell),
      .turn_ntiles(turn_ntiles),
      .turn_prb0(turn_prb0),
      .turn_block0(turn_block0),
      .turn_nblocks(turn_nblocks),
      .turn_llr_bytes(turn_llr_bytes),
      .turn_layers(turn_layers),
      .turn_qm(turn_qm),
      .turn_symbols(turn_symbols),
      .turn_prb_count(turn_prb_count),
      .turn_llr_addr(turn_llr_addr),
      .turn_llr_stride(turn_llr_stride),
      .turn_sinr_addr(turn_sinr_addr),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_job(tile_job),
      .tile_cell(tile_cell),
      .tile_iq_addr(tile_iq_addr),
      .tile_beats(tile_beats),
      .tile_streams(tile_streams),
      .tile_symbols(tile_symbols),
      .tile_first_of_block(tile_first_of_block),
      .tile_last_of_block(tile_last_of_block),
      .tile_fourth_cycle(seq_fourth_cycle),
      .tile_block_tiles(seq_block_tiles),
      .head_valid(head_valid),
      .head_killed(head_killed),
      .head_cell(head_cell),
      .head_job(head_job),
      .head_block(head_block),
      .head_ntiles(blk_ntiles),
      .head_taken(blk_fire),
      .job_held(job_held)
  );

  // Window of the picked turn
  // The window of a busy cell is locked in dl_regs, and a turn's job keeps
  // its cell busy, so the copy taken with the pick stays current.
  reg [AW-1:0] turn_win_base_reg;
  reg [AW-1:0] turn_win_limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_win_base_reg  <= {AW{1'b0}};
      turn_win_limit_reg <= {AW{1'b0}};
    end else if (turn_pick) begin
      turn_win_base_reg  <= cell_win_base[turn_pick_cell*AW+:AW];
      turn_win_limit_reg <= cell_win_limit[turn_pick_cell*AW+:AW];
    end
  end

  assign turn_win_base = turn_win_base_reg;
  assign turn_win_limit = turn_win_limit_reg;

  assign turn_taken = {{(NCELLS - 1) {1'b0}}, turn_valid && turn_ready} << turn_cell;
  assign tile_taken = {{(NCELLS - 1) {1'b0}}, seq_tile_fire} << tile_cell;
  assign tile_taken_slot = tile_job[0];

  // Turn scheduler and cycle charges
  dl_jobq_sched #(
      .N_ENGINES(N_ENGINES),
      .CHAN_BLOCK_CYCLES(CHAN_BLOCK_CYCLES)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cell_weight(cell_weight),
      .cell_in_flight(in_flight),
      .turn_req(turn_req),
      .turn_urgent(turn_urgent),
      .pick_valid(sched_pick_valid),
      .pick_cell(turn_pick_cell),
      .pick_take(turn_pick),
      .tile_fire(seq_tile_fire),
      .tile_cell(tile_cell),
      .tile_symbols(tile_symbols),
      .tile_streams(tile_streams),
      .tile_fourth_cycle(seq_fourth_cycle),
      .tile_block_tiles(seq_block_tiles),
      .racc_valid(racc_valid),
      .racc_cell(racc_job[`DL_JOB_W-1:1]),
      .racc_iters(racc_iters),
      .cell_cnt_cycles(cell_cnt_cycles)
  );

  // Block start in admission order
  // Every cell's block is compared with the head before the head cell picks
  // one, which keeps blk_valid inside its output budget.
  reg [NCELLS-1:0] blk_match;

  always @(*) begin : block_match
    integer k;
    for (k = 0; k < NCELLS; k = k + 1) begin
      blk_match[k] = c_blk_ready[k] && c_blk_block[k] == head_block;
    end
  end

  assign blk_valid = head_valid && !head_killed && blk_match[head_cell];
  assign blk_job = head_job;
  assign blk_cell = head_cell;
  assign blk_layers = c_layers[head_cell];
  assign blk_streams = c_streams[head_cell];
  assign blk_qm = c_qm[head_cell];
  assign blk_tp = c_tp[head_cell];
  assign blk_mode = c_mode[head_cell];
  assign blk_cap = c_cap[head_cell];
  assign blk_budget = c_budget[head_cell];
  assign blk_noise = c_blk_noise[head_cell];
  assign blk_hentry = head_cell;
  assign blk_block = head_block;
  assign blk_taken = {{(NCELLS - 1) {1'b0}}, blk_fire} << head_cell;

  // Read data is routed by destination, so its job field is not needed
  wire unused_rdd_job = ^rdd_job;

endmodule
