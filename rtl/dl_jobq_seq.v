// Turn and tile sequencer with the block order queue
//
// We latch the turn of the cell that the scheduler picked, offer it to
// dl_tile, then offer its tiles one by one. The first tile of every channel
// block pushes the block onto a queue, and blocks leave that queue for
// dl_chan in the same order. A killed job is dropped from both.

`include "dl_defs.vh"

module dl_jobq_seq (
    input wire clk,
    input wire rst_n,

    // Turn of the picked cell
    input  wire                         pick_valid,
    output wire                         pick_take,
    input  wire [       `DL_CELL_W-1:0] pick_cell,
    input  wire [        `DL_JOB_W-1:0] pick_job,
    input  wire [ `DL_TURN_TILES_W-1:0] pick_ntiles,
    input  wire [        `DL_PRB_W-1:0] pick_prb0,
    input  wire [        `DL_PRB_W-1:0] pick_block0,
    input  wire [ `DL_TURN_TILES_W-1:0] pick_nblocks,
    input  wire [  `DL_LLR_BYTES_W-1:0] pick_llr_bytes,
    input  wire [     `DL_LAYERS_W-1:0] pick_layers,
    input  wire [     `DL_QM_VEC_W-1:0] pick_qm,
    input  wire [    `DL_SYMBOLS_W-1:0] pick_symbols,
    input  wire [    `DL_STREAMS_W-1:0] pick_streams,
    input  wire [        `DL_PRB_W-1:0] pick_prb_count,
    input  wire [       `DL_ADDR_W-1:0] pick_llr_addr,
    input  wire [     `DL_STRIDE_W-1:0] pick_llr_stride,
    input  wire [       `DL_ADDR_W-1:0] pick_sinr_addr,
    input  wire [`DL_TILE_STRIDE_W-1:0] pick_tile_stride,
    input  wire [      `DL_BEATS_W-1:0] pick_tile_beats,
    input  wire [      `DL_CHBLK_W-1:0] pick_chblk,
    input  wire [       `DL_ADDR_W-1:0] pick_iq_addr,
    input  wire                         pick_mode,
    input  wire [ `DL_LAYER_MASK_W-1:0] pick_tp,

    input wire [`DL_NJOBS-1:0] job_killed,

    // Turn reservation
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

    // Tile admission and its cycle charge
    output wire                         tile_valid,
    input  wire                         tile_ready,
    output wire [        `DL_JOB_W-1:0] tile_job,
    output wire [       `DL_CELL_W-1:0] tile_cell,
    output wire [       `DL_ADDR_W-1:0] tile_iq_addr,
    output wire [      `DL_BEATS_W-1:0] tile_beats,
    output wire [    `DL_STREAMS_W-1:0] tile_streams,
    output wire [    `DL_SYMBOLS_W-1:0] tile_symbols,
    output wire                         tile_first_of_block,
    output wire                         tile_last_of_block,
    output wire                         tile_fourth_cycle,
    output wire [`DL_BLOCK_TILES_W-1:0] tile_block_tiles,

    // Head of the block order queue
    output wire                         head_valid,
    output wire                         head_killed,
    output wire [       `DL_CELL_W-1:0] head_cell,
    output wire [        `DL_JOB_W-1:0] head_job,
    output wire [        `DL_PRB_W-1:0] head_block,
    output wire [`DL_BLOCK_TILES_W-1:0] head_ntiles,
    input  wire                         head_taken,

    output wire [`DL_NJOBS-1:0] job_held
);

  localparam NJOBS = `DL_NJOBS;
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

  // Layer mask of a layer count
  function [`DL_LAYER_MASK_W-1:0] layer_mask;
    input [`DL_LAYERS_W-1:0] layers;
    begin
      layer_mask = (layers >= ALL_LAYERS) ? {`DL_LAYER_MASK_W{1'b1}} : ((LAYER_ONE << layers) - LAYER_ONE);
    end
  endfunction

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

  wire turn_pick = seq_state_reg == SEQ_IDLE && pick_valid;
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
            seq_cell_reg <= pick_cell;
            seq_job_reg <= pick_job;
            seq_ntiles_reg <= pick_ntiles;
            seq_prb0_reg <= pick_prb0;
            seq_block0_reg <= pick_block0;
            seq_nblocks_reg <= pick_nblocks;
            seq_llr_bytes_reg <= pick_llr_bytes;
            seq_layers_reg <= pick_layers;
            seq_qm_reg <= pick_qm;
            seq_symbols_reg <= pick_symbols;
            seq_streams_reg <= pick_streams;
            seq_prb_count_reg <= pick_prb_count;
            seq_llr_addr_reg <= pick_llr_addr;
            seq_llr_stride_reg <= pick_llr_stride;
            seq_sinr_addr_reg <= pick_sinr_addr;
            seq_tile_stride_reg <= pick_tile_stride;
            seq_tile_beats_reg <= pick_tile_beats;
            seq_chblk_reg <= pick_chblk;
            seq_prb_reg <= pick_prb0;
            seq_iq_addr_reg <= pick_iq_addr;
            seq_tile_reg <= {`DL_TURN_TILES_W{1'b0}};
            seq_fourth_cycle_reg <= pick_mode && (pick_tp & layer_mask(
                pick_layers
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

  assign tile_valid = seq_state_reg == SEQ_TILES && !seq_killed && !(first_of_block && fifo_full);
  assign tile_job = seq_job_reg;
  assign tile_cell = seq_cell_reg;
  assign tile_iq_addr = seq_iq_addr_reg;
  assign tile_beats = seq_tile_beats_reg;
  assign tile_streams = seq_streams_reg;
  assign tile_symbols = seq_symbols_reg;
  assign tile_first_of_block = first_of_block;
  assign tile_last_of_block = last_of_block;

  assign tile_fourth_cycle = seq_fourth_cycle_reg;
  assign tile_block_tiles = seq_block_tiles;
  assign pick_take = turn_pick;


  // Block queue head
  wire head_drop = head_valid && head_killed;
  wire fifo_pop = head_taken || head_drop;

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

  assign head_cell = fifo_cell_reg[fifo_read_reg];
  assign head_job = fifo_job_reg[fifo_read_reg];
  assign head_block = fifo_block_reg[fifo_read_reg];
  assign head_ntiles = fifo_ntiles_reg[fifo_read_reg];
  assign head_valid = fifo_valid_reg[fifo_read_reg];
  assign head_killed = job_killed[head_job];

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

endmodule
