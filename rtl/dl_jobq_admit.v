// Admission state of the job a cell is admitting
//
// We walk the job in turns of up to eight tiles, keep the cell's two H-store
// entries filled ahead of dl_chan with a read in flight for each, and hold the noise words of the oldest turn
// whose blocks have not all gone to dl_chan, or of the next turn while none
// is open. At most two turns are open, because the noise bank serves one turn
// at a time.

`include "dl_defs.vh"

module dl_jobq_admit (
    input wire clk,
    input wire rst_n,

    input wire [`DL_CELL_W-1:0] cell_index,

    // Job set-up and control from the cell
    input wire [          `DL_DATA_W-1:0] desc,
    input wire                            setup,
    input wire [      `DL_TILE_KIB_W-1:0] setup_tile_kib,
    input wire [         `DL_BEATS_W-1:0] setup_tile_beats,
    input wire [       `DL_H_BEATS_W-1:0] setup_h_beats,
    input wire [     `DL_BLOCK_KIB_W-1:0] setup_block_kib,
    input wire [           `DL_PRB_W-1:0] setup_nblocks,
    input wire [`DL_TILE_LLR_BYTES_W-1:0] setup_tile_llr_bytes,
    input wire                            setup_mode,
    input wire                            admit_slot,
    input wire                            admit_live,
    input wire                            admit_kill,
    input wire [      `DL_CELL_SLOTS-1:0] slot_dead,

    // Reads of H and noise
    output wire                      want_h,
    output wire                      h_first,
    output wire [    `DL_ADDR_W-1:0] h_addr,
    output wire [   `DL_BEATS_W-1:0] h_beats,
    input  wire                      grant_h,
    output wire                      want_noise,
    output wire [    `DL_ADDR_W-1:0] noise_addr,
    output wire [   `DL_BEATS_W-1:0] noise_beats,
    input  wire                      grant_noise,
    output wire [`DL_CELL_SLOTS-1:0] h_reading,
    output wire [`DL_CELL_SLOTS-1:0] noise_reading,
    output wire                      h_fill_entry,
    output wire                      h_use_entry,

    input wire                        rdd_valid,
    input wire [      `DL_DEST_W-1:0] rdd_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    input wire [     `DL_BEATS_W-1:0] rdd_beat,
    input wire [      `DL_DATA_W-1:0] rdd_data,
    input wire                        rds_valid,
    input wire [      `DL_DEST_W-1:0] rds_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rds_dest_index,
    input wire                        rds_error,
    input wire                        hdone_valid,
    input wire [    `DL_HENTRY_W-1:0] hdone_hentry,

    // Turn, tile and block admission
    output wire                         turn_req,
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

    output wire                   blk_ready,
    output wire [  `DL_PRB_W-1:0] blk_block,
    output wire [`DL_NOISE_W-1:0] blk_noise,
    output wire                   blk_last,
    input  wire                   blk_taken
);

  // H-store entry states
  localparam H_ENTRIES = 2;
  localparam H_STATE_W = 2;
  localparam [H_STATE_W-1:0] H_FREE = 0;
  localparam [H_STATE_W-1:0] H_READING = 1;
  localparam [H_STATE_W-1:0] H_LANDED = 2;
  localparam [H_STATE_W-1:0] H_SENT = 3;

  // Noise bank states
  localparam NOISE_STATE_W = 2;
  localparam [NOISE_STATE_W-1:0] NOISE_EMPTY = 0;
  localparam [NOISE_STATE_W-1:0] NOISE_READING = 1;
  localparam [NOISE_STATE_W-1:0] NOISE_LANDED = 2;

  // Open turns
  localparam OPEN_W = 2;
  localparam [OPEN_W-1:0] OPEN_MAX = 2;

  // Turn and noise geometry: a turn holds up to eight tiles and blocks, a
  // noise beat sixteen block words
  localparam TILE_INDEX_W = 3;
  localparam NOISE_PER_BEAT = `DL_DATA_W / `DL_NOISE_W;
  localparam NOISE_WORD_W = 4;
  localparam NOISE_BEAT_W = `DL_PRB_W - NOISE_WORD_W;
  localparam [`DL_PRB_W-1:0] PRB_ONE = 1;
  localparam [`DL_PRB_W-1:0] TURN_PRBS = `DL_TURN_TILES;
  localparam [`DL_TURN_TILES_W-1:0] TURN_TILES = `DL_TURN_TILES;
  localparam [`DL_TURN_TILES_W-1:0] TILES_ONE = 1;
  localparam [`DL_BEATS_W-1:0] ONE_BEAT = 1;
  localparam [`DL_BEATS_W-1:0] TWO_BEATS = 2;
  localparam [`DL_CELL_SLOTS-1:0] SLOT_ONE = 1;

  integer i;

  // Job geometry
  reg [`DL_TILE_KIB_W-1:0] tile_kib_reg;
  reg [`DL_BEATS_W-1:0] tile_beats_reg;
  reg [`DL_H_BEATS_W-1:0] h_beats_reg;
  reg [`DL_BLOCK_KIB_W-1:0] block_kib_reg;
  reg [`DL_PRB_W-1:0] nblocks_reg;
  reg [`DL_TILE_LLR_BYTES_W-1:0] tile_llr_bytes_reg;
  reg mode_reg;

  // Progress
  reg [`DL_PRB_W-1:0] turn_prb_reg;
  reg [`DL_ADDR_W-1:0] iq_next_reg;
  reg [`DL_PRB_W-1:0] blocks_sent_reg;

  // H-store entries
  reg [H_STATE_W-1:0] h_state_reg[0:H_ENTRIES-1];
  reg [`DL_PRB_W-1:0] h_block_reg[0:H_ENTRIES-1];
  reg [H_ENTRIES-1:0] h_slot_reg;
  reg [`DL_PRB_W-1:0] h_next_reg;
  reg [`DL_ADDR_W-1:0] h_addr_reg;

  // Open turns and their noise words
  reg [`DL_PRB_W-1:0] rec_block0_reg[0:OPEN_MAX-1];
  reg [`DL_TURN_TILES_W-1:0] rec_nblocks_reg[0:OPEN_MAX-1];
  reg [OPEN_W-1:0] rec_count_reg;
  reg [NOISE_STATE_W-1:0] noise_state_reg;
  reg noise_slot_reg;
  reg [`DL_PRB_W-1:0] noise_first_reg;
  reg [`DL_PRB_W-1:0] noise_last_reg;
  reg [`DL_NOISE_W-1:0] noise_word_reg[0:`DL_TURN_TILES-1];

  // Descriptor fields
  wire [`DL_ADDR_W-1:0] desc_iq = {desc[`DL_DESC_IQ_HI], desc[`DL_DESC_IQ_LO]};
  wire [`DL_ADDR_W-1:0] desc_h = {desc[`DL_DESC_H_HI], desc[`DL_DESC_H_LO]};
  wire [`DL_ADDR_W-1:0] desc_noise = {desc[`DL_DESC_NOISE_HI], desc[`DL_DESC_NOISE_LO]};
  wire [`DL_PRB_W-1:0] prb_count = desc[`DL_DESC_PRB_COUNT];
  wire [`DL_CHBLK_W-1:0] chblk = desc[`DL_DESC_CHBLK];

  // Turn geometry. The first turn takes the PRBs past a multiple of eight,
  // rounded up to whole blocks, so that the job ends on a full turn and the
  // drain of the turn before it overlaps the last turn's search.
  wire [`DL_PRB_W-1:0] prb_left = prb_count - turn_prb_reg;
  wire [`DL_TURN_TILES_W-1:0] chblk_minus_one = (TILES_ONE << chblk) - TILES_ONE;
  wire [`DL_TURN_TILES_W-1:0] head_tiles = ({{(`DL_TURN_TILES_W - TILE_INDEX_W) {1'b0}},
      prb_count[TILE_INDEX_W-1:0]} + chblk_minus_one) & ~chblk_minus_one;
  wire head_turn = turn_prb_reg == {`DL_PRB_W{1'b0}} && head_tiles != {`DL_TURN_TILES_W{1'b0}} &&
      prb_left > TURN_PRBS;
  wire [`DL_TURN_TILES_W-1:0] ntiles = head_turn ? head_tiles : (prb_left > TURN_PRBS) ? TURN_TILES :
      prb_left[`DL_TURN_TILES_W-1:0];
  wire [`DL_TURN_TILES_W-1:0] turn_blocks = (ntiles + chblk_minus_one) >> chblk;
  wire [`DL_PRB_W-1:0] block0 = turn_prb_reg >> chblk;

  // Noise read covers the beats holding the head turn's words. With no turn
  // open it reads the next turn's words, so the first block of a turn does
  // not wait a memory latency after the turn is taken.
  wire [`DL_PRB_W-1:0] head_first = rec_block0_reg[0];
  wire [`DL_PRB_W-1:0] head_last = rec_block0_reg[0] +
      {{(`DL_PRB_W - `DL_TURN_TILES_W) {1'b0}}, rec_nblocks_reg[0]} - PRB_ONE;
  wire [`DL_PRB_W-1:0] read_first = (rec_count_reg != {OPEN_W{1'b0}}) ? head_first : block0;
  wire [`DL_PRB_W-1:0] read_last = (rec_count_reg != {OPEN_W{1'b0}}) ? head_last :
      block0 + {{(`DL_PRB_W - `DL_TURN_TILES_W) {1'b0}}, turn_blocks} - PRB_ONE;
  wire [NOISE_BEAT_W-1:0] noise_beat0 = noise_first_reg[`DL_PRB_W-1:NOISE_WORD_W];

  // Open turn records
  wire record_pop = blk_taken && rec_count_reg != {OPEN_W{1'b0}} && blk_block == head_last;
  wire noise_used = blk_taken && blk_block == noise_last_reg;
  wire record_push_index = rec_count_reg[0] ^ record_pop;

  // Noise words of the beat that fall inside the head turn
  reg [NOISE_PER_BEAT-1:0] noise_in_turn;
  reg [`DL_PRB_W-1:0] noise_word_block[0:NOISE_PER_BEAT-1];
  wire [NOISE_BEAT_W-1:0] noise_rdd_beat = noise_beat0 + rdd_beat[NOISE_BEAT_W-1:0];
  always @(*) begin
    for (i = 0; i < NOISE_PER_BEAT; i = i + 1) begin
      noise_word_block[i] = {noise_rdd_beat, i[NOISE_WORD_W-1:0]};
      noise_in_turn[i] = noise_word_block[i] >= noise_first_reg && noise_word_block[i] <= noise_last_reg;
    end
  end

  // Inputs addressed to this cell
  // The H-store index carries the entry above the cell
  wire [`DL_DEST_INDEX_W-1:0] own_index = {{(`DL_DEST_INDEX_W - `DL_CELL_W) {1'b0}}, cell_index};
  wire rds_entry = rds_dest_index[`DL_CELL_W];
  wire rdd_noise = rdd_valid && rdd_dest == `DL_RD_NOISE && rdd_dest_index == own_index &&
      noise_state_reg == NOISE_READING;
  wire rds_h = rds_valid && rds_dest == `DL_RD_HSTORE && rds_dest_index[`DL_CELL_W-1:0] == cell_index &&
      h_state_reg[rds_entry] == H_READING;
  wire rds_noise = rds_valid && rds_dest == `DL_RD_NOISE && rds_dest_index == own_index &&
      noise_state_reg == NOISE_READING;
  wire hdone_mine = hdone_valid && hdone_hentry == cell_index;

  // Both entries can be read at once and land in any order, so the entry
  // holding the job's next block is the one sent. dl_chan reads the entry it
  // was sent, or the one being sent in the cycle it takes the block.
  wire fill_entry = h_state_reg[0] != H_FREE;
  wire [H_ENTRIES-1:0] h_next_landed;
  assign h_next_landed[0] = h_state_reg[0] == H_LANDED && h_slot_reg[0] == admit_slot &&
      h_block_reg[0] == blocks_sent_reg;
  assign h_next_landed[1] = h_state_reg[1] == H_LANDED && h_slot_reg[1] == admit_slot &&
      h_block_reg[1] == blocks_sent_reg;
  wire h_send = h_next_landed[1];
  wire h_any_sent = h_state_reg[0] == H_SENT || h_state_reg[1] == H_SENT;
  wire h_sent_entry = h_state_reg[1] == H_SENT;
  wire h_take_landed = rds_h && !rds_error && !slot_dead[h_slot_reg[rds_entry]];

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_kib_reg <= {`DL_TILE_KIB_W{1'b0}};
      tile_beats_reg <= {`DL_BEATS_W{1'b0}};
      h_beats_reg <= {`DL_H_BEATS_W{1'b0}};
      block_kib_reg <= {`DL_BLOCK_KIB_W{1'b0}};
      nblocks_reg <= {`DL_PRB_W{1'b0}};
      tile_llr_bytes_reg <= {`DL_TILE_LLR_BYTES_W{1'b0}};
      mode_reg <= 1'b0;
      turn_prb_reg <= {`DL_PRB_W{1'b0}};
      iq_next_reg <= {`DL_ADDR_W{1'b0}};
      blocks_sent_reg <= {`DL_PRB_W{1'b0}};
      h_state_reg[0] <= H_FREE;
      h_state_reg[1] <= H_FREE;
      h_block_reg[0] <= {`DL_PRB_W{1'b0}};
      h_block_reg[1] <= {`DL_PRB_W{1'b0}};
      h_slot_reg <= {H_ENTRIES{1'b0}};
      h_next_reg <= {`DL_PRB_W{1'b0}};
      h_addr_reg <= {`DL_ADDR_W{1'b0}};
      rec_count_reg <= {OPEN_W{1'b0}};
      rec_block0_reg[0] <= {`DL_PRB_W{1'b0}};
      rec_block0_reg[1] <= {`DL_PRB_W{1'b0}};
      rec_nblocks_reg[0] <= {`DL_TURN_TILES_W{1'b0}};
      rec_nblocks_reg[1] <= {`DL_TURN_TILES_W{1'b0}};
      noise_state_reg <= NOISE_EMPTY;
      noise_slot_reg <= 1'b0;
      noise_first_reg <= {`DL_PRB_W{1'b0}};
      noise_last_reg <= {`DL_PRB_W{1'b0}};
      for (i = 0; i < `DL_TURN_TILES; i = i + 1) begin
        noise_word_reg[i] <= {`DL_NOISE_W{1'b0}};
      end
    end else begin
      // Validation result sets up the job
      if (setup) begin
        tile_kib_reg <= setup_tile_kib;
        tile_beats_reg <= setup_tile_beats;
        h_beats_reg <= setup_h_beats;
        block_kib_reg <= setup_block_kib;
        nblocks_reg <= setup_nblocks;
        tile_llr_bytes_reg <= setup_tile_llr_bytes;
        mode_reg <= setup_mode;
        turn_prb_reg <= {`DL_PRB_W{1'b0}};
        iq_next_reg <= desc_iq;
        blocks_sent_reg <= {`DL_PRB_W{1'b0}};
        h_next_reg <= {`DL_PRB_W{1'b0}};
        h_addr_reg <= desc_h;
        rec_count_reg <= {OPEN_W{1'b0}};
      end

      // A turn is picked only after every tile of the previous one, so the IQ
      // address of the next turn just follows the tiles
      if (turn_taken) begin
        turn_prb_reg <= turn_prb_reg + {{(`DL_PRB_W - `DL_TURN_TILES_W) {1'b0}}, ntiles};
      end
      if (tile_taken) begin
        iq_next_reg <= iq_next_reg + {{(`DL_ADDR_W - `DL_TILE_STRIDE_W) {1'b0}}, turn_tile_stride};
      end

      // Open turn records, popped when a turn's last block is sent
      if (admit_kill) begin
        rec_count_reg <= {OPEN_W{1'b0}};
      end else begin
        if (record_pop) begin
          rec_block0_reg[0]  <= rec_block0_reg[1];
          rec_nblocks_reg[0] <= rec_nblocks_reg[1];
        end
        if (turn_taken) begin
          rec_block0_reg[record_push_index]  <= block0;
          rec_nblocks_reg[record_push_index] <= turn_blocks;
        end
        rec_count_reg <= rec_count_reg + {{(OPEN_W - 1) {1'b0}}, turn_taken} -
            {{(OPEN_W - 1) {1'b0}}, record_pop};
      end

      if (blk_taken) begin
        blocks_sent_reg <= blocks_sent_reg + PRB_ONE;
      end

      // H-store entries
      if (grant_h) begin
        h_state_reg[fill_entry] <= H_READING;
        h_block_reg[fill_entry] <= h_next_reg;
        h_slot_reg[fill_entry] <= admit_slot;
        h_next_reg <= h_next_reg + PRB_ONE;
        h_addr_reg <= h_addr_reg + {{(`DL_ADDR_W - `DL_BLOCK_KIB_W - `DL_KIB_SHIFT) {1'b0}}, block_kib_reg,
            {`DL_KIB_SHIFT{1'b0}}};
      end

      // A failed or dead read frees its entry
      if (rds_h) begin
        h_state_reg[rds_entry] <= h_take_landed ? H_LANDED : H_FREE;
      end

      for (i = 0; i < H_ENTRIES; i = i + 1) begin
        if (h_state_reg[i] == H_LANDED) begin
          if (blk_taken && h_send == i[0]) begin
            h_state_reg[i] <= H_SENT;
          end else if (slot_dead[h_slot_reg[i]]) begin
            h_state_reg[i] <= H_FREE;
          end
        end else if (h_state_reg[i] == H_SENT) begin
          if (hdone_mine) begin
            h_state_reg[i] <= H_FREE;
          end
        end
      end

      // Noise bank of the oldest open turn
      case (noise_state_reg)
        NOISE_EMPTY: begin
          if (grant_noise) begin
            noise_state_reg <= NOISE_READING;
            noise_slot_reg  <= admit_slot;
            noise_first_reg <= read_first;
            noise_last_reg  <= read_last;
          end
        end
        NOISE_READING: begin
          if (rds_noise) begin
            noise_state_reg <= (rds_error || slot_dead[noise_slot_reg]) ? NOISE_EMPTY :
                NOISE_LANDED;
          end
        end
        NOISE_LANDED: begin
          if (noise_used || slot_dead[noise_slot_reg]) begin
            noise_state_reg <= NOISE_EMPTY;
          end
        end
        default: noise_state_reg <= NOISE_EMPTY;
      endcase

      if (rdd_noise) begin
        for (i = 0; i < NOISE_PER_BEAT; i = i + 1) begin
          if (noise_in_turn[i]) begin
            noise_word_reg[noise_word_block[i][TILE_INDEX_W-1:0]] <= rdd_data[`DL_NOISE_W*i+:`DL_NOISE_W];
          end
        end
      end
    end
  end

  // Reads
  assign want_h = admit_live && (h_state_reg[0] == H_FREE || h_state_reg[1] == H_FREE) &&
      h_next_reg < nblocks_reg;
  assign h_first = h_next_reg == {`DL_PRB_W{1'b0}};
  assign h_addr = h_addr_reg;
  assign h_beats = {{(`DL_BEATS_W - `DL_H_BEATS_W) {1'b0}}, h_beats_reg};
  assign want_noise = admit_live && (rec_count_reg != {OPEN_W{1'b0}} || turn_prb_reg < prb_count) &&
      noise_state_reg == NOISE_EMPTY;
  assign noise_addr = desc_noise + {{(`DL_ADDR_W - NOISE_BEAT_W - `DL_BEAT_SHIFT) {1'b0}},
      read_first[`DL_PRB_W-1:NOISE_WORD_W], {`DL_BEAT_SHIFT{1'b0}}};
  assign noise_beats = (read_last[`DL_PRB_W-1:NOISE_WORD_W] == read_first[`DL_PRB_W-1:NOISE_WORD_W]) ?
      ONE_BEAT : TWO_BEATS;
  assign h_reading = ((h_state_reg[0] == H_READING) ? (SLOT_ONE << h_slot_reg[0]) : {`DL_CELL_SLOTS{1'b0}}) |
      ((h_state_reg[1] == H_READING) ? (SLOT_ONE << h_slot_reg[1]) : {`DL_CELL_SLOTS{1'b0}});
  assign h_fill_entry = fill_entry;
  assign h_use_entry = h_any_sent ? h_sent_entry : h_send;
  assign noise_reading = (noise_state_reg == NOISE_READING) ? (SLOT_ONE << noise_slot_reg) :
      {`DL_CELL_SLOTS{1'b0}};

  // Turns
  assign turn_req = admit_live && turn_prb_reg < prb_count && rec_count_reg != OPEN_MAX;
  assign turn_prb0 = turn_prb_reg;
  assign turn_ntiles = ntiles;
  assign turn_block0 = block0;
  assign turn_nblocks = turn_blocks;
  assign turn_llr_bytes = {{(`DL_LLR_BYTES_W - `DL_TILE_LLR_BYTES_W) {1'b0}}, tile_llr_bytes_reg} *
      {{(`DL_LLR_BYTES_W - `DL_TURN_TILES_W) {1'b0}}, ntiles};
  assign turn_iq_addr = iq_next_reg;
  assign turn_tile_stride = {tile_kib_reg, {`DL_KIB_SHIFT{1'b0}}};
  assign turn_tile_beats = tile_beats_reg;
  assign turn_chblk = chblk;
  assign job_prb_count = prb_count;
  assign job_layers = desc[`DL_DESC_LAYERS];
  assign job_streams = desc[`DL_DESC_STREAMS];
  assign job_symbols = desc[`DL_DESC_SYMBOLS];
  assign job_qm = desc[`DL_DESC_QM];
  assign job_tp = desc[`DL_DESC_TP];
  assign job_mode = mode_reg;
  assign job_cap = desc[`DL_DESC_CAP];
  assign job_budget = desc[`DL_DESC_BUDGET];
  assign job_llr_addr = {desc[`DL_DESC_LLR_HI], desc[`DL_DESC_LLR_LO]};
  assign job_llr_stride = desc[`DL_DESC_LLR_STRIDE];
  assign job_sinr_addr = {desc[`DL_DESC_SINR_HI], desc[`DL_DESC_SINR_LO]};

  // Block start
  assign blk_ready = admit_live && (h_next_landed != {H_ENTRIES{1'b0}}) && !h_any_sent &&
      noise_state_reg == NOISE_LANDED && rec_count_reg != {OPEN_W{1'b0}} &&
      blocks_sent_reg >= noise_first_reg && blocks_sent_reg <= noise_last_reg;
  assign blk_block = blocks_sent_reg;
  assign blk_noise = noise_word_reg[blocks_sent_reg[TILE_INDEX_W-1:0]];
  assign blk_last = blocks_sent_reg + PRB_ONE == nblocks_reg;

  // The cell and the validator read the other descriptor fields, and H
  // blocks start on a beat
  wire unused_desc = ^{desc, desc_h[`DL_BEAT_SHIFT-1:0], rdd_beat[`DL_BEATS_W-1:NOISE_BEAT_W]};

endmodule
