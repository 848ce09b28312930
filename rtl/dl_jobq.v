// Job queue: descriptor rings, validation, turn and tile admission, kills
//
// Each cell runs its own ring and job slots in dl_jobq_cell, and dl_jobq_arb
// takes the cells' read commands, completions, ring errors and kills in turn.
// Here we share the validator, the turn scheduler and the turn and tile ports
// to dl_tile. Blocks go to dl_chan strictly in the order their first tiles
// were admitted, because dl_mf pairs tiles with blocks in that order.

`include "dl_defs.vh"

module dl_jobq #(
    parameter N_STREAMS         = 32,
    parameter N_LAYERS          = 16,
    parameter N_ENGINES         = 4,
    parameter CHAN_BLOCK_CYCLES = 416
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

    // Kill broadcast
    output wire                 kill_valid,
    output wire [`DL_JOB_W-1:0] kill_job,

    // Completions to dl_cmpl
    output wire                      cmp_valid,
    input  wire                      cmp_ready,
    output wire [     `DL_JOB_W-1:0] cmp_job,
    output wire                      cmp_has_job,
    output wire [    `DL_CELL_W-1:0] cmp_cell,
    output wire [  `DL_STATUS_W-1:0] cmp_status,
    output wire [    `DL_CODE_W-1:0] cmp_code,
    output wire [   `DL_FLAGS_W-1:0] cmp_flags,
    output wire [ `DL_REC_TAG_W-1:0] cmp_tag,
    output wire [`DL_REC_SLOT_W-1:0] cmp_slot,
    output wire [`DL_REC_WORD_W-1:0] cmp_res,
    output wire [ `DL_COUNTER_W-1:0] cmp_age,
    output wire [    `DL_ADDR_W-1:0] cmp_err_addr,
    input  wire                      retire_valid,
    input  wire [    `DL_CELL_W-1:0] retire_cell,
    input  wire                      retire_failed,

    // Singular blocks from dl_chan and REs leaving the search
    input wire                   chan_singular_valid,
    input wire [  `DL_JOB_W-1:0] chan_singular_job,
    input wire                   racc_valid,
    input wire [ `DL_CELL_W-1:0] racc_cell,
    input wire [`DL_ITERS_W-1:0] racc_iters,

    output wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles
);

  localparam NCELLS = `DL_NCELLS;
  localparam NJOBS = `DL_NJOBS;
  localparam IW = `DL_RING_IDX_W;
  localparam AW = `DL_ADDR_W;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_INDEX_W = 3;

  localparam SEQ_W = 2;
  localparam [SEQ_W-1:0] SEQ_IDLE = 0;
  localparam [SEQ_W-1:0] SEQ_TURN = 1;
  localparam [SEQ_W-1:0] SEQ_TILES = 2;

  localparam [`DL_PRB_W-1:0] PRB_ONE = 1;
  localparam [`DL_LAYERS_W-1:0] ALL_LAYERS = `DL_LAYER_MASK_W;
  localparam [`DL_LAYER_MASK_W-1:0] LAYER_ONE = 1;

  integer n;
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
  wire [NCELLS-1:0] cell_cmp_has_job;
  wire [NCELLS*`DL_STATUS_W-1:0] cell_cmp_status;
  wire [NCELLS*`DL_CODE_W-1:0] cell_cmp_code;
  wire [NCELLS*`DL_FLAGS_W-1:0] cell_cmp_flags;
  wire [NCELLS*`DL_REC_TAG_W-1:0] cell_cmp_tag;
  wire [NCELLS*`DL_REC_SLOT_W-1:0] cell_cmp_slot;
  wire [NCELLS*`DL_REC_WORD_W-1:0] cell_cmp_res;
  wire [NCELLS*`DL_COUNTER_W-1:0] cell_cmp_age;
  wire [NCELLS*AW-1:0] cell_cmp_err_addr;
  wire [NCELLS-1:0] err_req;
  wire [NCELLS-1:0] in_flight;
  wire [NCELLS*`DL_CODE_W-1:0] cell_err_code;
  wire [NCELLS*AW-1:0] cell_err_addr;

  // Grants back to the cells
  wire [NCELLS-1:0] rq_grant;
  wire [NCELLS-1:0] cmp_ack;
  wire [NCELLS-1:0] err_ack;
  wire [NJOBS-1:0] kill_ack;
  wire [NCELLS-1:0] turn_taken;
  wire [NCELLS-1:0] tile_taken;
  wire tile_taken_slot;
  wire [NCELLS-1:0] blk_taken;
  wire [NJOBS-1:0] job_held;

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
          .cmp_has_job(cell_cmp_has_job[c]),
          .cmp_status(cell_cmp_status[c*`DL_STATUS_W+:`DL_STATUS_W]),
          .cmp_code(cell_cmp_code[c*`DL_CODE_W+:`DL_CODE_W]),
          .cmp_flags(cell_cmp_flags[c*`DL_FLAGS_W+:`DL_FLAGS_W]),
          .cmp_tag(cell_cmp_tag[c*`DL_REC_TAG_W+:`DL_REC_TAG_W]),
          .cmp_slot(cell_cmp_slot[c*`DL_REC_SLOT_W+:`DL_REC_SLOT_W]),
          .cmp_res(cell_cmp_res[c*`DL_REC_WORD_W+:`DL_REC_WORD_W]),
          .cmp_age(cell_cmp_age[c*`DL_COUNTER_W+:`DL_COUNTER_W]),
          .cmp_err_addr(cell_cmp_err_addr[c*AW+:AW]),
          .cmp_ack(cmp_ack[c]),
          .retire_valid(retire_hit[c]),
          .retire_failed(retire_failed),
          .err_req(err_req[c]),
          .err_code(cell_err_code[c*`DL_CODE_W+:`DL_CODE_W]),
          .err_addr(cell_err_addr[c*AW+:AW]),
          .err_ack(err_ack[c]),
          .in_flight(in_flight[c]),
          .chan_singular_valid(chan_singular_valid),
          .chan_singular_job(chan_singular_job)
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
      .cell_cmp_has_job(cell_cmp_has_job),
      .cell_cmp_status(cell_cmp_status),
      .cell_cmp_code(cell_cmp_code),
      .cell_cmp_flags(cell_cmp_flags),
      .cell_cmp_tag(cell_cmp_tag),
      .cell_cmp_slot(cell_cmp_slot),
      .cell_cmp_res(cell_cmp_res),
      .cell_cmp_age(cell_cmp_age),
      .cell_cmp_err_addr(cell_cmp_err_addr),
      .cmp_ack(cmp_ack),
      .cmp_valid(cmp_valid),
      .cmp_ready(cmp_ready),
      .cmp_job(cmp_job),
      .cmp_has_job(cmp_has_job),
      .cmp_cell(cmp_cell),
      .cmp_status(cmp_status),
      .cmp_code(cmp_code),
      .cmp_flags(cmp_flags),
      .cmp_tag(cmp_tag),
      .cmp_slot(cmp_slot),
      .cmp_res(cmp_res),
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

  // Turn and tile sequencer
  reg [SEQ_W-1:0] seq_state_reg;
  reg [`DL_CELL_W-1:0] seq_cell_reg;
  reg [`DL_JOB_W-1:0] seq_job_reg;
  reg [`DL_TURN_TILES_W-1:0] seq_ntiles_reg;
  reg [`DL_PRB_W-1:0] seq_prb0_reg;
  reg [`DL_PRB_W-1:0] seq_block0_reg;
  reg [`DL_TURN_TILES_W-1:0] seq_nblocks_reg;
  reg [`DL_LLR_BYTES_W-1:0] seq_llr_bytes_reg;
  reg [`DL_LAYERS_W-1:0] seq_layers_reg;
  reg [`DL_QM_VEC_W-1:0] seq_qm_reg;
  reg [`DL_SYMBOLS_W-1:0] seq_symbols_reg;
  reg [`DL_STREAMS_W-1:0] seq_streams_reg;
  reg [`DL_PRB_W-1:0] seq_prb_count_reg;
  reg [AW-1:0] seq_llr_addr_reg;
  reg [`DL_STRIDE_W-1:0] seq_llr_stride_reg;
  reg [AW-1:0] seq_sinr_addr_reg;
  reg [`DL_TILE_STRIDE_W-1:0] seq_tile_stride_reg;
  reg [`DL_BEATS_W-1:0] seq_tile_beats_reg;
  reg [`DL_CHBLK_W-1:0] seq_chblk_reg;
  reg [`DL_PRB_W-1:0] seq_prb_reg;
  reg [`DL_TURN_TILES_W-1:0] seq_tile_reg;
  reg [AW-1:0] seq_iq_addr_reg;
  reg seq_fourth_cycle_reg;

  wire sched_pick_valid;
  wire [`DL_CELL_W-1:0] turn_pick_cell;
  wire turn_pick = seq_state_reg == SEQ_IDLE && sched_pick_valid && turn_req[turn_pick_cell];
  wire seq_killed = job_killed[seq_job_reg];

  // Tile position inside its channel block
  wire [`DL_PRB_W-1:0] chblk_mask = (PRB_ONE << seq_chblk_reg) - PRB_ONE;
  wire [`DL_PRB_W-1:0] seq_prb_next = seq_prb_reg + PRB_ONE;
  wire first_of_block = (seq_prb_reg & chblk_mask) == {`DL_PRB_W{1'b0}};
  wire last_of_block = (seq_prb_next & chblk_mask) == {`DL_PRB_W{1'b0}} ||
      seq_prb_next == seq_prb_count_reg;
  wire [`DL_PRB_W-1:0] prb_remaining = seq_prb_count_reg - seq_prb_reg;
  wire [`DL_PRB_W-1:0] chblk_prbs = PRB_ONE << seq_chblk_reg;
  wire [`DL_BLOCK_TILES_W-1:0] block_tiles = (prb_remaining < chblk_prbs) ?
      prb_remaining[`DL_BLOCK_TILES_W-1:0] : chblk_prbs[`DL_BLOCK_TILES_W-1:0];
  wire [`DL_PRB_W-1:0] seq_block_remaining = seq_prb_count_reg - (seq_prb_reg & ~chblk_mask);
  wire [`DL_BLOCK_TILES_W-1:0] seq_block_tiles = (seq_block_remaining < chblk_prbs) ?
      seq_block_remaining[`DL_BLOCK_TILES_W-1:0] : chblk_prbs[`DL_BLOCK_TILES_W-1:0];

  // Block order queue
  reg [`DL_CELL_W-1:0] fifo_cell_reg[0:FIFO_DEPTH-1];
  reg [`DL_JOB_W-1:0] fifo_job_reg[0:FIFO_DEPTH-1];
  reg [`DL_PRB_W-1:0] fifo_block_reg[0:FIFO_DEPTH-1];
  reg [`DL_BLOCK_TILES_W-1:0] fifo_ntiles_reg[0:FIFO_DEPTH-1];
  reg [FIFO_DEPTH-1:0] fifo_valid_reg;
  reg [FIFO_INDEX_W-1:0] fifo_read_reg;
  reg [FIFO_INDEX_W-1:0] fifo_write_reg;
  wire fifo_full = &fifo_valid_reg;

  wire seq_turn_fire = turn_valid && turn_ready;
  wire seq_tile_fire = tile_valid && tile_ready;
  wire fifo_push = seq_tile_fire && first_of_block;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_state_reg <= SEQ_IDLE;
      seq_cell_reg <= {`DL_CELL_W{1'b0}};
      seq_job_reg <= {`DL_JOB_W{1'b0}};
      seq_ntiles_reg <= {`DL_TURN_TILES_W{1'b0}};
      seq_prb0_reg <= {`DL_PRB_W{1'b0}};
      seq_block0_reg <= {`DL_PRB_W{1'b0}};
      seq_nblocks_reg <= {`DL_TURN_TILES_W{1'b0}};
      seq_llr_bytes_reg <= {`DL_LLR_BYTES_W{1'b0}};
      seq_layers_reg <= {`DL_LAYERS_W{1'b0}};
      seq_qm_reg <= {`DL_QM_VEC_W{1'b0}};
      seq_symbols_reg <= {`DL_SYMBOLS_W{1'b0}};
      seq_streams_reg <= {`DL_STREAMS_W{1'b0}};
      seq_prb_count_reg <= {`DL_PRB_W{1'b0}};
      seq_llr_addr_reg <= {AW{1'b0}};
      seq_llr_stride_reg <= {`DL_STRIDE_W{1'b0}};
      seq_sinr_addr_reg <= {AW{1'b0}};
      seq_tile_stride_reg <= {`DL_TILE_STRIDE_W{1'b0}};
      seq_tile_beats_reg <= {`DL_BEATS_W{1'b0}};
      seq_chblk_reg <= {`DL_CHBLK_W{1'b0}};
      seq_prb_reg <= {`DL_PRB_W{1'b0}};
      seq_tile_reg <= {`DL_TURN_TILES_W{1'b0}};
      seq_iq_addr_reg <= {AW{1'b0}};
      seq_fourth_cycle_reg <= 1'b0;
    end else begin
      case (seq_state_reg)
        SEQ_IDLE: begin
          if (turn_pick) begin
            seq_state_reg <= SEQ_TURN;
            seq_cell_reg <= turn_pick_cell;
            seq_job_reg <= c_turn_job[turn_pick_cell];
            seq_ntiles_reg <= c_turn_ntiles[turn_pick_cell];
            seq_prb0_reg <= c_turn_prb0[turn_pick_cell];
            seq_block0_reg <= c_turn_block0[turn_pick_cell];
            seq_nblocks_reg <= c_turn_nblocks[turn_pick_cell];
            seq_llr_bytes_reg <= c_turn_llr_bytes[turn_pick_cell];
            seq_layers_reg <= c_layers[turn_pick_cell];
            seq_qm_reg <= c_qm[turn_pick_cell];
            seq_symbols_reg <= c_symbols[turn_pick_cell];
            seq_streams_reg <= c_streams[turn_pick_cell];
            seq_prb_count_reg <= c_prb_count[turn_pick_cell];
            seq_llr_addr_reg <= c_llr_addr[turn_pick_cell];
            seq_llr_stride_reg <= c_llr_stride[turn_pick_cell];
            seq_sinr_addr_reg <= c_sinr_addr[turn_pick_cell];
            seq_tile_stride_reg <= c_turn_tile_stride[turn_pick_cell];
            seq_tile_beats_reg <= c_turn_tile_beats[turn_pick_cell];
            seq_chblk_reg <= c_turn_chblk[turn_pick_cell];
            seq_prb_reg <= c_turn_prb0[turn_pick_cell];
            seq_iq_addr_reg <= c_turn_iq_addr[turn_pick_cell];
            seq_tile_reg <= {`DL_TURN_TILES_W{1'b0}};
            seq_fourth_cycle_reg <= c_mode[turn_pick_cell] && (c_tp[turn_pick_cell] & layer_mask(
                c_layers[turn_pick_cell]
            )) != {`DL_LAYER_MASK_W{1'b0}};
          end
        end

        SEQ_TURN: begin
          if (seq_killed) begin
            seq_state_reg <= SEQ_IDLE;
          end else if (seq_turn_fire) begin
            seq_state_reg <= SEQ_TILES;
          end
        end

        SEQ_TILES: begin
          if (seq_killed) begin
            seq_state_reg <= SEQ_IDLE;
          end else if (seq_tile_fire) begin
            seq_prb_reg <= seq_prb_next;
            seq_tile_reg <= seq_tile_reg + 1'b1;
            seq_iq_addr_reg <= seq_iq_addr_reg + {{(AW - `DL_TILE_STRIDE_W) {1'b0}}, seq_tile_stride_reg};
            if (seq_tile_reg + 1'b1 == seq_ntiles_reg) begin
              seq_state_reg <= SEQ_IDLE;
            end
          end
        end

        default: seq_state_reg <= SEQ_IDLE;
      endcase
    end
  end

  // A killed job's valid is withdrawn, every unit drops its work anyway
  assign turn_valid = seq_state_reg == SEQ_TURN && !seq_killed;
  assign turn_job = seq_job_reg;
  assign turn_cell = seq_cell_reg;
  assign turn_ntiles = seq_ntiles_reg;
  assign turn_prb0 = seq_prb0_reg;
  assign turn_block0 = seq_block0_reg;
  assign turn_nblocks = seq_nblocks_reg;
  assign turn_llr_bytes = seq_llr_bytes_reg;
  assign turn_layers = seq_layers_reg;
  assign turn_qm = seq_qm_reg;
  assign turn_symbols = seq_symbols_reg;
  assign turn_prb_count = seq_prb_count_reg;
  assign turn_llr_addr = seq_llr_addr_reg;
  assign turn_llr_stride = seq_llr_stride_reg;
  assign turn_sinr_addr = seq_sinr_addr_reg;
  assign turn_win_base = cell_win_base[seq_cell_reg*AW+:AW];
  assign turn_win_limit = cell_win_limit[seq_cell_reg*AW+:AW];

  assign tile_valid = seq_state_reg == SEQ_TILES && !seq_killed && !(first_of_block && fifo_full);
  assign tile_job = seq_job_reg;
  assign tile_cell = seq_cell_reg;
  assign tile_iq_addr = seq_iq_addr_reg;
  assign tile_beats = seq_tile_beats_reg;
  assign tile_streams = seq_streams_reg;
  assign tile_symbols = seq_symbols_reg;
  assign tile_first_of_block = first_of_block;
  assign tile_last_of_block = last_of_block;

  assign turn_taken = {{(NCELLS - 1) {1'b0}}, seq_turn_fire} << seq_cell_reg;
  assign tile_taken = {{(NCELLS - 1) {1'b0}}, seq_tile_fire} << seq_cell_reg;
  assign tile_taken_slot = seq_job_reg[0];

  // Turn scheduler and cycle charges
  function [`DL_LAYER_MASK_W-1:0] layer_mask;
    input [`DL_LAYERS_W-1:0] layers;
    begin
      layer_mask = (layers >= ALL_LAYERS) ? {`DL_LAYER_MASK_W{1'b1}} : ((LAYER_ONE << layers) - LAYER_ONE);
    end
  endfunction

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
      .tile_cell(seq_cell_reg),
      .tile_symbols(seq_symbols_reg),
      .tile_streams(seq_streams_reg),
      .tile_fourth_cycle(seq_fourth_cycle_reg),
      .tile_block_tiles(seq_block_tiles),
      .racc_valid(racc_valid),
      .racc_cell(racc_cell),
      .racc_iters(racc_iters),
      .cell_cnt_cycles(cell_cnt_cycles)
  );

  // Block start in admission order
  wire [`DL_CELL_W-1:0] head_cell = fifo_cell_reg[fifo_read_reg];
  wire [`DL_JOB_W-1:0] head_job = fifo_job_reg[fifo_read_reg];
  wire [`DL_PRB_W-1:0] head_block = fifo_block_reg[fifo_read_reg];
  wire head_valid = fifo_valid_reg[fifo_read_reg];
  wire head_killed = job_killed[head_job];
  wire head_drop = head_valid && head_killed;
  wire blk_fire = blk_valid && blk_ready;
  wire fifo_pop = blk_fire || head_drop;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_valid_reg <= {FIFO_DEPTH{1'b0}};
      fifo_read_reg  <= {FIFO_INDEX_W{1'b0}};
      fifo_write_reg <= {FIFO_INDEX_W{1'b0}};
      for (n = 0; n < FIFO_DEPTH; n = n + 1) begin
        fifo_cell_reg[n] <= {`DL_CELL_W{1'b0}};
        fifo_job_reg[n] <= {`DL_JOB_W{1'b0}};
        fifo_block_reg[n] <= {`DL_PRB_W{1'b0}};
        fifo_ntiles_reg[n] <= {`DL_BLOCK_TILES_W{1'b0}};
      end
    end else begin
      if (fifo_pop) begin
        fifo_valid_reg[fifo_read_reg] <= 1'b0;
        fifo_read_reg <= fifo_read_reg + 1'b1;
      end
      if (fifo_push) begin
        fifo_valid_reg[fifo_write_reg] <= 1'b1;
        fifo_cell_reg[fifo_write_reg] <= seq_cell_reg;
        fifo_job_reg[fifo_write_reg] <= seq_job_reg;
        fifo_block_reg[fifo_write_reg] <= seq_prb_reg >> seq_chblk_reg;
        fifo_ntiles_reg[fifo_write_reg] <= block_tiles;
        fifo_write_reg <= fifo_write_reg + 1'b1;
      end
    end
  end

  assign blk_valid = head_valid && !head_killed && c_blk_ready[head_cell] &&
      c_blk_block[head_cell] == head_block;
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
  assign blk_ntiles = fifo_ntiles_reg[fifo_read_reg];
  assign blk_block = head_block;
  assign blk_taken = {{(NCELLS - 1) {1'b0}}, blk_fire} << head_cell;

  // Jobs still named by the sequencer or the block queue cannot retire
  reg [NJOBS-1:0] held;
  always @(*) begin
    held = {NJOBS{1'b0}};
    if (seq_state_reg != SEQ_IDLE) begin
      held[seq_job_reg] = 1'b1;
    end
    for (n = 0; n < FIFO_DEPTH; n = n + 1) begin
      if (fifo_valid_reg[n]) begin
        held[fifo_job_reg[n]] = 1'b1;
      end
    end
  end
  assign job_held = held;

  // Read data is routed by destination, so its job field is not needed
  wire unused_rdd_job = ^rdd_job;

endmodule
