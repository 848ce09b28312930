`include "dl_defs.vh"

// Turn table and LLR/SINR staging of dl_tile
//
// A turn reserves staging for all of its REs when it is accepted, and turns
// are kept in a ring of eight entries that is released in order. Staging
// holds one word per RE with every layer's eight LLR bytes, so an RE is
// written whole. The REs of one layer-symbol row sit in consecutive words,
// spread over eight banks by the low bits of their position in the row, so
// the drain reads eight REs of a row per cycle.
module dl_tile_turns #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    // Turn reservation
    input wire turn_valid,
    output wire turn_ready,
    input wire [`DL_JOB_W-1:0] turn_job,
    input wire [`DL_CELL_W-1:0] turn_cell,
    input wire [`DL_TURN_TILES_W-1:0] turn_ntiles,
    input wire [`DL_PRB_W-1:0] turn_prb0,
    input wire [`DL_PRB_W-1:0] turn_block0,
    input wire [`DL_TURN_TILES_W-1:0] turn_nblocks,
    input wire [`DL_LAYERS_W-1:0] turn_layers,
    input wire [`DL_QM_VEC_W-1:0] turn_qm,
    input wire [`DL_SYMBOLS_W-1:0] turn_symbols,
    input wire [`DL_PRB_W-1:0] turn_prb_count,
    input wire [`DL_ADDR_W-1:0] turn_llr_addr,
    input wire [`DL_STRIDE_W-1:0] turn_llr_stride,
    input wire [`DL_ADDR_W-1:0] turn_sinr_addr,
    input wire [`DL_ADDR_W-1:0] turn_win_base,
    input wire [`DL_ADDR_W-1:0] turn_win_limit,

    // Tile admission
    input wire adm_fire,
    output wire adm_open,
    output wire [`DL_JOB_W-1:0] adm_job,
    output wire [`DL_TAG_W-1:0] adm_tag,
    output wire [`DL_ADDR_W-1:0] adm_win_base,
    output wire [`DL_ADDR_W-1:0] adm_win_limit,

    // LLRs from dl_soft
    input wire llr_valid,
    output wire llr_ready,
    input wire [`DL_JOB_W-1:0] llr_job,
    input wire [`DL_TAG_W-1:0] llr_tag,
    input wire [`DL_RE_W-1:0] llr_re,
    input wire [N_LAYERS*`DL_RE_LLR_W-1:0] llr_data,

    // SINR records from dl_chan
    input wire sinr_valid,
    output wire sinr_ready,
    input wire [`DL_JOB_W-1:0] sinr_job,
    input wire [`DL_PRB_W-1:0] sinr_block,
    input wire [`DL_SINR_REC_W-1:0] sinr_data,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // Oldest turn
    output wire tail_valid,
    output wire tail_complete,
    output wire tail_killed,
    output wire [`DL_TURN_INDEX_W-1:0] tail_index,
    output wire [`DL_JOB_W-1:0] tail_job,
    output wire [`DL_CELL_W-1:0] tail_cell,
    output wire [`DL_TURN_TILES_W-1:0] tail_ntiles,
    output wire [`DL_PRB_W-1:0] tail_prb0,
    output wire [`DL_PRB_W-1:0] tail_block0,
    output wire [`DL_TURN_TILES_W-1:0] tail_nblocks,
    output wire [`DL_LAYERS_W-1:0] tail_layers,
    output wire [`DL_QM_VEC_W-1:0] tail_qm,
    output wire [`DL_SYMBOLS_W-1:0] tail_symbols,
    output wire [`DL_PRB_W-1:0] tail_prb_count,
    output wire [`DL_ADDR_W-1:0] tail_llr_addr,
    output wire [`DL_STRIDE_W-1:0] tail_llr_stride,
    output wire [`DL_ADDR_W-1:0] tail_sinr_addr,
    output wire [`DL_ADDR_W-1:0] tail_win_base,
    output wire [`DL_ADDR_W-1:0] tail_win_limit,
    output wire [`DL_STAGE_GROUP_W-1:0] tail_base_group,
    output wire [`DL_ROW_GROUPS_W-1:0] tail_row_groups,
    input wire release_symbol,
    input wire release_tail,

    // Staging read port
    input wire stage_rd_en,
    input wire [`DL_STAGE_GROUP_W-1:0] stage_rd_group,
    output wire [`DL_STAGE_BANKS*N_LAYERS*`DL_RE_LLR_W-1:0] stage_rd_data,
    input wire sinr_rd_en,
    input wire [`DL_SINR_ADDR_W-1:0] sinr_rd_addr,
    output wire [`DL_SINR_REC_W-1:0] sinr_rd_data
);

  localparam TURN_W = `DL_TURN_INDEX_W;
  localparam TURNS = 1 << TURN_W;
  localparam TILE_W = $clog2(`DL_TURN_TILES);
  localparam BANKS = `DL_STAGE_BANKS;
  localparam BANK_W = $clog2(BANKS);
  localparam LLR_W = N_LAYERS * `DL_RE_LLR_W;
  localparam STAGE_GROUPS = `DL_STAGE_GROUPS;
  localparam GROUP_W = `DL_STAGE_GROUP_W;
  localparam ROW_GROUPS_W = `DL_ROW_GROUPS_W;
  localparam GROUPS_W = `DL_TURN_GROUPS_W;
  localparam RES_W = `DL_TURN_RES_COUNT_W;
  localparam RES_PER_SYMBOL = 12;
  localparam SUBCARRIER_W = $clog2(RES_PER_SYMBOL);
  localparam ROW_RES_W = $clog2(`DL_TURN_TILES * RES_PER_SYMBOL + 1);
  localparam POSITION_W = $clog2(`DL_TURN_TILES * RES_PER_SYMBOL);
  localparam SYMBOL_W = `DL_SYMBOLS_W;
  localparam BLOCK_OFFSET_W = $clog2(`DL_TURN_TILES);
  localparam SINR_W = `DL_SINR_REC_W;
  localparam SINR_DEPTH = TURNS * `DL_TURN_TILES;
  localparam [ROW_RES_W-1:0] TILE_RES = RES_PER_SYMBOL;
  localparam [SUBCARRIER_W-1:0] SYMBOL_RES = RES_PER_SYMBOL;
  // Staging group sums: base, row offset and position in the row
  localparam GROUP_PAD_W = GROUP_W - GROUPS_W;
  localparam ROW_PAD_W = GROUP_W + 1 - GROUPS_W;
  localparam POSITION_PAD_W = GROUP_W + 1 - (POSITION_W - BANK_W);
  localparam ROW_GROUPS_PAD_W = GROUP_W - ROW_GROUPS_W;
  // r * 171 >> 11 equals r / 12 for every RE index r below 168
  localparam DIV12_FACTOR_W = 8;
  localparam DIV12_W = `DL_RE_W + DIV12_FACTOR_W;
  localparam [DIV12_W-1:0] DIV12_FACTOR = 171;
  localparam DIV12_SHIFT = 11;

  // Turn table
  reg [TURNS-1:0] valid_reg;
  reg [TURNS-1:0] killed_reg;
  reg [`DL_JOB_W-1:0] job_reg[0:TURNS-1];
  reg [`DL_CELL_W-1:0] cell_reg[0:TURNS-1];
  reg [`DL_TURN_TILES_W-1:0] ntiles_reg[0:TURNS-1];
  reg [`DL_PRB_W-1:0] prb0_reg[0:TURNS-1];
  reg [`DL_PRB_W-1:0] block0_reg[0:TURNS-1];
  reg [`DL_PRB_W:0] block_end_reg[0:TURNS-1];
  reg [`DL_TURN_TILES_W-1:0] nblocks_reg[0:TURNS-1];
  reg [`DL_LAYERS_W-1:0] layers_reg[0:TURNS-1];
  reg [`DL_QM_VEC_W-1:0] qm_reg[0:TURNS-1];
  reg [`DL_SYMBOLS_W-1:0] symbols_reg[0:TURNS-1];
  reg [`DL_PRB_W-1:0] prb_count_reg[0:TURNS-1];
  reg [`DL_ADDR_W-1:0] llr_addr_reg[0:TURNS-1];
  reg [`DL_STRIDE_W-1:0] llr_stride_reg[0:TURNS-1];
  reg [`DL_ADDR_W-1:0] sinr_addr_reg[0:TURNS-1];
  reg [`DL_ADDR_W-1:0] win_base_reg[0:TURNS-1];
  reg [`DL_ADDR_W-1:0] win_limit_reg[0:TURNS-1];
  reg [GROUP_W-1:0] base_group_reg[0:TURNS-1];
  reg [ROW_GROUPS_W-1:0] row_groups_reg[0:TURNS-1];
  reg [GROUPS_W-1:0] groups_reg[0:TURNS-1];
  reg [RES_W-1:0] res_expected_reg[0:TURNS-1];
  reg [RES_W-1:0] res_count_reg[0:TURNS-1];
  reg [`DL_TURN_TILES_W-1:0] sinr_count_reg[0:TURNS-1];

  reg [TURN_W-1:0] head_reg;
  reg [TURN_W-1:0] tail_reg;
  reg [TURN_W:0] count_reg;
  reg [GROUP_W-1:0] head_group_reg;
  reg [GROUP_W-1:0] used_groups_reg;
  reg [GROUPS_W-1:0] tail_released_reg;

  // Reservation size
  function [ROW_GROUPS_W-1:0] row_groups_of(input [`DL_TURN_TILES_W-1:0] tiles);
    reg [ROW_RES_W-1:0] row_res;
    begin
      row_res = {{(ROW_RES_W - `DL_TURN_TILES_W) {1'b0}}, tiles} * TILE_RES;
      row_groups_of = row_res[ROW_RES_W-1:BANK_W] +
          {{(ROW_GROUPS_W - 1) {1'b0}}, (row_res[BANK_W-1:0] != {BANK_W{1'b0}})};
    end
  endfunction

  wire [ROW_RES_W-1:0] turn_row_res = {{(ROW_RES_W - `DL_TURN_TILES_W) {1'b0}}, turn_ntiles} * TILE_RES;
  wire [ROW_GROUPS_W-1:0] turn_row_groups = row_groups_of(turn_ntiles);
  wire [GROUPS_W-1:0] turn_groups = turn_symbols * turn_row_groups;
  wire [GROUP_W-1:0] free_groups = STAGE_GROUPS[GROUP_W-1:0] - used_groups_reg;
  wire [RES_W-1:0] turn_res = turn_row_res * turn_symbols;

  // Turn offer
  //
  // A turn is taken at the earliest in the cycle after it is first offered,
  // on a fit worked out in the cycle before, so turn_ready comes from flops.
  // Until a turn is taken, ring entries and staging can only be freed, so
  // the early check never lets in a turn that does not fit.
  //
  // The multiply and compare of the offered size do not fit behind the input
  // budget, so the free staging is compared with every tile and symbol count
  // from flops, and the offer only selects its entry.
  localparam SIZE_W = `DL_TURN_TILES_W + `DL_SYMBOLS_W;

  reg offer_held_reg;
  reg offer_fits_reg;
  reg [(1<<SIZE_W)-1:0] fit_by_size;
  wire turn_accept = turn_valid && turn_ready;

  always @(*) begin : fit_table
    integer tiles;
    integer symbols;
    reg [GROUPS_W-1:0] groups;
    for (tiles = 0; tiles < (1 << `DL_TURN_TILES_W); tiles = tiles + 1) begin
      for (symbols = 0; symbols < (1 << `DL_SYMBOLS_W); symbols = symbols + 1) begin
        groups = symbols[`DL_SYMBOLS_W-1:0] * row_groups_of(tiles[`DL_TURN_TILES_W-1:0]);
        fit_by_size[{
          tiles[`DL_TURN_TILES_W-1:0], symbols[`DL_SYMBOLS_W-1:0]
        }] = ({{GROUP_PAD_W{1'b0}}, groups} <= free_groups);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_held_reg <= 1'b0;
      offer_fits_reg <= 1'b0;
    end else begin
      offer_held_reg <= turn_valid && !turn_accept;
      offer_fits_reg <= (count_reg != TURNS) && fit_by_size[{turn_ntiles, turn_symbols}];
    end
  end

  assign turn_ready = offer_held_reg && offer_fits_reg;

  // The offer is held until it is taken, so its staging groups and RE count
  // are worked out from its size in the cycle before, like the fit.
  reg [GROUPS_W-1:0] offer_groups_reg;
  reg [ROW_GROUPS_W-1:0] offer_row_groups_reg;
  reg [RES_W-1:0] offer_res_reg;

  always @(posedge clk) begin
    offer_groups_reg <= turn_groups;
    offer_row_groups_reg <= turn_row_groups;
    offer_res_reg <= turn_res;
  end

  wire [GROUP_W:0] head_group_sum = {1'b0, head_group_reg} + {{ROW_PAD_W{1'b0}}, offer_groups_reg};
  wire [GROUP_W-1:0] head_group_next = (head_group_sum >= STAGE_GROUPS) ?
      head_group_sum[GROUP_W-1:0] - STAGE_GROUPS[GROUP_W-1:0] : head_group_sum[GROUP_W-1:0];

  // Admission
  //
  // dl_jobq offers the tiles of a turn right after the turn and before its
  // next turn, so an offered tile always belongs to the newest turn. We keep
  // that turn's admission state in flops, loaded with the turn and stepped
  // by each admission, so nothing on the admission ports depends on the
  // offered tile.
  reg adm_open_reg;
  reg [`DL_JOB_W-1:0] adm_job_reg;
  reg [TURN_W-1:0] adm_turn_reg;
  reg [`DL_TURN_TILES_W-1:0] adm_count_reg;
  reg [`DL_TURN_TILES_W-1:0] adm_ntiles_reg;
  reg [`DL_ADDR_W-1:0] adm_win_base_reg;
  reg [`DL_ADDR_W-1:0] adm_win_limit_reg;

  wire adm_take = adm_fire && adm_open_reg;
  wire [`DL_TURN_TILES_W-1:0] adm_count_next = adm_count_reg + 1'b1;
  wire adm_close = (kill_valid && (kill_job == adm_job_reg)) || (release_tail && (tail_reg == adm_turn_reg)) ||
      (adm_take && (adm_count_next >= adm_ntiles_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      adm_open_reg <= 1'b0;
    end else if (turn_accept) begin
      adm_open_reg <= (turn_ntiles != {`DL_TURN_TILES_W{1'b0}}) && !(kill_valid && (kill_job == turn_job));
    end else if (adm_close) begin
      adm_open_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (turn_accept) begin
      adm_job_reg <= turn_job;
      adm_turn_reg <= head_reg;
      adm_count_reg <= {`DL_TURN_TILES_W{1'b0}};
      adm_ntiles_reg <= turn_ntiles;
      adm_win_base_reg <= turn_win_base;
      adm_win_limit_reg <= turn_win_limit;
    end else if (adm_take) begin
      adm_count_reg <= adm_count_next;
    end
  end

  assign adm_open = adm_open_reg;
  assign adm_job = adm_job_reg;
  assign adm_tag = {adm_turn_reg, adm_count_reg[TILE_W-1:0]};
  assign adm_win_base = adm_win_base_reg;
  assign adm_win_limit = adm_win_limit_reg;

  // LLR fill, stage 1
  reg fill1_valid_reg;
  reg [TURN_W-1:0] fill1_turn_reg;
  reg [TILE_W-1:0] fill1_tile_reg;
  reg [`DL_RE_W-1:0] fill1_re_reg;
  reg [LLR_W-1:0] fill1_data_reg;

  wire [TURN_W-1:0] llr_turn = llr_tag[`DL_TAG_W-1:TILE_W];
  wire llr_take = llr_valid && valid_reg[llr_turn] && !killed_reg[llr_turn] &&
      (job_reg[llr_turn] == llr_job) && !(kill_valid && (kill_job == llr_job));

  assign llr_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill1_valid_reg <= 1'b0;
    end else begin
      fill1_valid_reg <= llr_take;
    end
  end

  always @(posedge clk) begin
    if (llr_take) begin
      fill1_turn_reg <= llr_turn;
      fill1_tile_reg <= llr_tag[TILE_W-1:0];
      fill1_re_reg   <= llr_re;
      fill1_data_reg <= llr_data;
    end
  end

  // Symbol, subcarrier and staging group of the RE
  wire [DIV12_W-1:0] re_times_171 = {{(DIV12_W - `DL_RE_W) {1'b0}}, fill1_re_reg} * DIV12_FACTOR;
  wire [SYMBOL_W-1:0] fill1_symbol = re_times_171[DIV12_SHIFT+:SYMBOL_W];
  wire [SUBCARRIER_W-1:0] fill1_symbol_res_low = fill1_symbol[SUBCARRIER_W-1:0] * SYMBOL_RES;
  wire [SUBCARRIER_W-1:0] fill1_subcarrier = fill1_re_reg[SUBCARRIER_W-1:0] - fill1_symbol_res_low;
  wire unused_product = &{1'b0, re_times_171[DIV12_W-1], re_times_171[DIV12_SHIFT-1:0]};
  wire [POSITION_W-1:0] fill1_position = {{(POSITION_W - TILE_W) {1'b0}}, fill1_tile_reg} * TILE_RES +
      {{(POSITION_W - SUBCARRIER_W) {1'b0}}, fill1_subcarrier};

  wire [GROUPS_W-1:0] fill1_row_offset = fill1_symbol * row_groups_reg[fill1_turn_reg];
  wire [GROUP_W:0] fill1_group_sum = {1'b0, base_group_reg[fill1_turn_reg]} +
      {{ROW_PAD_W{1'b0}}, fill1_row_offset} + {{POSITION_PAD_W{1'b0}}, fill1_position[POSITION_W-1:BANK_W]};
  wire [GROUP_W-1:0] fill1_group = (fill1_group_sum >= STAGE_GROUPS) ?
      fill1_group_sum[GROUP_W-1:0] - STAGE_GROUPS[GROUP_W-1:0] : fill1_group_sum[GROUP_W-1:0];
  wire fill1_write = fill1_valid_reg && valid_reg[fill1_turn_reg] && !killed_reg[fill1_turn_reg] &&
      !(kill_valid && (kill_job == job_reg[fill1_turn_reg]));

  // LLR fill, stage 2
  //
  // The staging address fans out to 48 macros per bank, so every bank gets
  // its own registered copy of the group and the enable, formed a cycle
  // ahead. A copy loads only with its own bank, so synthesis cannot merge
  // the copies back into one net.
  reg fill2_write_reg;
  reg [TURN_W-1:0] fill2_turn_reg;
  reg [LLR_W-1:0] fill2_data_reg;
  reg [BANKS-1:0] bank_wr_en_reg;
  reg [GROUP_W-1:0] bank_wr_group_reg[0:BANKS-1];

  always @(posedge clk) begin : fill2_enables
    integer j;
    if (!rst_n) begin
      fill2_write_reg <= 1'b0;
      bank_wr_en_reg  <= {BANKS{1'b0}};
    end else begin
      fill2_write_reg <= fill1_write;
      for (j = 0; j < BANKS; j = j + 1) begin
        bank_wr_en_reg[j] <= fill1_write && (fill1_position[BANK_W-1:0] == j[BANK_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin : fill2_fields
    integer j;
    if (fill1_write) begin
      fill2_turn_reg <= fill1_turn_reg;
      fill2_data_reg <= fill1_data_reg;
    end

    for (j = 0; j < BANKS; j = j + 1) begin
      if (fill1_write && (fill1_position[BANK_W-1:0] == j[BANK_W-1:0])) begin
        bank_wr_group_reg[j] <= fill1_group;
      end
    end
  end

  // Staging reads, registered per bank for the same reason, so the drain's
  // request reaches the RAMs a cycle after it is made. These copies all load
  // together, and keep stops synthesis from merging them.
  reg stage_rd_en_reg;
  reg sinr_rd_en_reg;
  reg [`DL_SINR_ADDR_W-1:0] sinr_rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_rd_en_reg <= 1'b0;
      sinr_rd_en_reg  <= 1'b0;
    end else begin
      stage_rd_en_reg <= stage_rd_en;
      sinr_rd_en_reg  <= sinr_rd_en;
    end
  end

  always @(posedge clk) begin
    if (sinr_rd_en) begin
      sinr_rd_addr_reg <= sinr_rd_addr;
    end
  end

  // Staging banks
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      reg [GROUP_W-1:0] rd_group_reg;

      (* keep *)
      always @(posedge clk) begin
        if (stage_rd_en) begin
          rd_group_reg <= stage_rd_group;
        end
      end

      dl_ram_1r1w #(
          .WIDTH(LLR_W),
          .DEPTH(STAGE_GROUPS)
      ) u_stage_ram (
          .clk(clk),
          .wr_en(bank_wr_en_reg[b]),
          .wr_addr(bank_wr_group_reg[b]),
          .wr_data(fill2_data_reg),
          .rd_en(stage_rd_en_reg),
          .rd_addr(rd_group_reg),
          .rd_data(stage_rd_data[b*LLR_W+:LLR_W])
      );
    end
  endgenerate

  // SINR fill
  //
  // The path from sinr_block is kept short. A turn keeps the end of its
  // block range, so the record's block is compared with both ends side by
  // side, the lowest matching turn is picked by a tree, and the block's
  // offset in the turn is worked out after the register.
  reg [ TURNS-1:0] sinr_match;
  reg [ TURNS-1:0] pick_found [0:TURN_W];
  reg [TURN_W-1:0] pick_index [0:TURN_W] [0:TURNS-1];

  always @(*) begin : sinr_lookup
    integer i;
    integer level;
    for (i = 0; i < TURNS; i = i + 1) begin
      sinr_match[i] = valid_reg[i] && !killed_reg[i] && (job_reg[i] == sinr_job) &&
          (sinr_block >= block0_reg[i]) && ({1'b0, sinr_block} < block_end_reg[i]);
      pick_found[0][i] = sinr_match[i];
      pick_index[0][i] = i[TURN_W-1:0];
    end

    for (level = 1; level <= TURN_W; level = level + 1) begin
      for (i = 0; i < TURNS; i = i + 1) begin
        pick_found[level][i] = 1'b0;
        pick_index[level][i] = {TURN_W{1'b0}};
      end
      for (i = 0; i < (TURNS >> level); i = i + 1) begin
        pick_found[level][i] = pick_found[level-1][2*i] || pick_found[level-1][2*i+1];
        pick_index[level][i] = pick_found[level-1][2*i] ?
            pick_index[level-1][2*i] : pick_index[level-1][2*i+1];
      end
    end
  end

  wire sinr_found = pick_found[TURN_W][0];
  wire [TURN_W-1:0] sinr_index = pick_index[TURN_W][0];

  wire sinr_take = sinr_valid && sinr_found && !(kill_valid && (kill_job == sinr_job));

  assign sinr_ready = 1'b1;

  reg sinr_wr_valid_reg;
  reg [TURN_W-1:0] sinr_wr_turn_reg;
  reg [BLOCK_OFFSET_W-1:0] sinr_wr_block_reg;
  reg [SINR_W-1:0] sinr_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sinr_wr_valid_reg <= 1'b0;
    end else begin
      sinr_wr_valid_reg <= sinr_take;
    end
  end

  always @(posedge clk) begin
    if (sinr_take) begin
      sinr_wr_turn_reg <= sinr_index;
    end

    // The record and its block load on sinr_valid alone, because the turn
    // lookup on their enables does not fit behind the input budget.
    if (sinr_valid) begin
      sinr_wr_block_reg <= sinr_block[BLOCK_OFFSET_W-1:0];
      sinr_wr_data_reg  <= sinr_data;
    end
  end

  // A turn that takes a record stays in its entry until the write, so its
  // first block is still at hand.
  wire [BLOCK_OFFSET_W-1:0] sinr_wr_offset = sinr_wr_block_reg - block0_reg[sinr_wr_turn_reg][BLOCK_OFFSET_W-1:0];

  wire sinr_write = sinr_wr_valid_reg && valid_reg[sinr_wr_turn_reg] && !killed_reg[sinr_wr_turn_reg];

  dl_ram_1r1w #(
      .WIDTH(SINR_W),
      .DEPTH(SINR_DEPTH)
  ) u_sinr_ram (
      .clk(clk),
      .wr_en(sinr_write),
      .wr_addr({sinr_wr_turn_reg, sinr_wr_offset}),
      .wr_data(sinr_wr_data_reg),
      .rd_en(sinr_rd_en_reg),
      .rd_addr(sinr_rd_addr_reg),
      .rd_data(sinr_rd_data)
  );

  // Table update
  always @(posedge clk) begin : table_update
    integer i;
    if (!rst_n) begin
      valid_reg <= {TURNS{1'b0}};
      killed_reg <= {TURNS{1'b0}};
      head_reg <= {TURN_W{1'b0}};
      tail_reg <= {TURN_W{1'b0}};
      count_reg <= {(TURN_W + 1) {1'b0}};
      head_group_reg <= {GROUP_W{1'b0}};
      used_groups_reg <= {GROUP_W{1'b0}};
      tail_released_reg <= {GROUPS_W{1'b0}};
    end else begin
      for (i = 0; i < TURNS; i = i + 1) begin
        if (turn_accept && (head_reg == i[TURN_W-1:0])) begin
          valid_reg[i] <= 1'b1;
          killed_reg[i] <= kill_valid && (kill_job == turn_job);
          res_count_reg[i] <= {RES_W{1'b0}};
          sinr_count_reg[i] <= {`DL_TURN_TILES_W{1'b0}};
        end else if (valid_reg[i]) begin
          if (release_tail && (tail_reg == i[TURN_W-1:0])) begin
            valid_reg[i] <= 1'b0;
          end

          if (kill_valid && (kill_job == job_reg[i])) begin
            killed_reg[i] <= 1'b1;
          end

          if (fill2_write_reg && (fill2_turn_reg == i[TURN_W-1:0])) begin
            res_count_reg[i] <= res_count_reg[i] + 1'b1;
          end

          if (sinr_write && (sinr_wr_turn_reg == i[TURN_W-1:0])) begin
            sinr_count_reg[i] <= sinr_count_reg[i] + 1'b1;
          end
        end
      end

      if (turn_accept) begin
        head_reg <= head_reg + 1'b1;
        head_group_reg <= head_group_next;
      end

      if (release_tail) begin
        tail_reg <= tail_reg + 1'b1;
      end

      if (turn_accept && !release_tail) begin
        count_reg <= count_reg + 1'b1;
      end else if (!turn_accept && release_tail) begin
        count_reg <= count_reg - 1'b1;
      end

      // The drain frees the oldest turn's staging one symbol at a time, and
      // the rest with the turn
      if (release_tail) begin
        tail_released_reg <= {GROUPS_W{1'b0}};
      end else if (release_symbol) begin
        tail_released_reg <= tail_released_reg +
            {{(GROUPS_W - ROW_GROUPS_W) {1'b0}}, row_groups_reg[tail_reg]};
      end
      used_groups_reg <= used_groups_reg + (turn_accept ? {{GROUP_PAD_W{1'b0}}, offer_groups_reg} : {GROUP_W{1'b0}}) -
          (release_symbol ? {{ROW_GROUPS_PAD_W{1'b0}}, row_groups_reg[tail_reg]} : {GROUP_W{1'b0}}) -
          (release_tail ? {{GROUP_PAD_W{1'b0}}, groups_reg[tail_reg] - tail_released_reg} : {GROUP_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (turn_accept) begin
      job_reg[head_reg] <= turn_job;
      cell_reg[head_reg] <= turn_cell;
      ntiles_reg[head_reg] <= turn_ntiles;
      prb0_reg[head_reg] <= turn_prb0;
      block0_reg[head_reg] <= turn_block0;
      block_end_reg[head_reg] <= {1'b0, turn_block0} + {{(`DL_PRB_W + 1 - `DL_TURN_TILES_W) {1'b0}}, turn_nblocks};
      nblocks_reg[head_reg] <= turn_nblocks;
      layers_reg[head_reg] <= turn_layers;
      qm_reg[head_reg] <= turn_qm;
      symbols_reg[head_reg] <= turn_symbols;
      prb_count_reg[head_reg] <= turn_prb_count;
      llr_addr_reg[head_reg] <= turn_llr_addr;
      llr_stride_reg[head_reg] <= turn_llr_stride;
      sinr_addr_reg[head_reg] <= turn_sinr_addr;
      win_base_reg[head_reg] <= turn_win_base;
      win_limit_reg[head_reg] <= turn_win_limit;
      base_group_reg[head_reg] <= head_group_reg;
      row_groups_reg[head_reg] <= offer_row_groups_reg;
      groups_reg[head_reg] <= offer_groups_reg;
      res_expected_reg[head_reg] <= offer_res_reg;
    end
  end

  // Oldest turn's fields. Each group of outputs selects with its own copy
  // of the tail pointer, because one pointer for all of them went through a
  // chain of 12 buffers and missed the output budget. The copies load
  // together, and keep stops synthesis from merging them.
  reg [TURN_W-1:0] tail_state_reg;
  reg [TURN_W-1:0] tail_format_reg;
  reg [TURN_W-1:0] tail_address_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      tail_state_reg   <= {TURN_W{1'b0}};
      tail_format_reg  <= {TURN_W{1'b0}};
      tail_address_reg <= {TURN_W{1'b0}};
    end else if (release_tail) begin
      tail_state_reg   <= tail_state_reg + 1'b1;
      tail_format_reg  <= tail_format_reg + 1'b1;
      tail_address_reg <= tail_address_reg + 1'b1;
    end
  end

  assign tail_valid = valid_reg[tail_state_reg];
  assign tail_complete = (res_count_reg[tail_state_reg] == res_expected_reg[tail_state_reg]) &&
      (sinr_count_reg[tail_state_reg] == nblocks_reg[tail_state_reg]);
  assign tail_killed = killed_reg[tail_state_reg];
  assign tail_index = tail_reg;
  assign tail_job = job_reg[tail_state_reg];
  assign tail_cell = cell_reg[tail_state_reg];
  assign tail_ntiles = ntiles_reg[tail_state_reg];
  assign tail_prb0 = prb0_reg[tail_state_reg];
  assign tail_block0 = block0_reg[tail_state_reg];
  assign tail_nblocks = nblocks_reg[tail_state_reg];
  assign tail_base_group = base_group_reg[tail_state_reg];
  assign tail_row_groups = row_groups_reg[tail_state_reg];
  assign tail_layers = layers_reg[tail_format_reg];
  assign tail_qm = qm_reg[tail_format_reg];
  assign tail_symbols = symbols_reg[tail_format_reg];
  assign tail_prb_count = prb_count_reg[tail_format_reg];
  assign tail_llr_stride = llr_stride_reg[tail_format_reg];
  assign tail_llr_addr = llr_addr_reg[tail_address_reg];
  assign tail_sinr_addr = sinr_addr_reg[tail_address_reg];
  assign tail_win_base = win_base_reg[tail_address_reg];
  assign tail_win_limit = win_limit_reg[tail_address_reg];

endmodule
