// Weighted turn scheduler and the CNT_CYCLES counters
//
// Each cell with a job in flight holds a credit per unit of weight. A tile's
// cycles are charged when it is admitted and an RE's iterations when it leaves
// the search, both multiplied by 840/w, which is exact for every weight from 1
// to 8. Each time the cells together have been charged one round, every cell
// gets the same refill. After any urgent first turn of a cell that was idle,
// the next turn goes to a requesting cell that is owed one, which means its
// credit is not negative, and heavier cells among those get a lead. Only
// when no such cell asks does the turn go to the one with the most credit.

`include "dl_defs.vh"

module dl_jobq_sched #(
    parameter N_ENGINES         = 4,
    parameter CHAN_BLOCK_CYCLES = 416,
    parameter QUANTUM_CYCLES    = 64,
    parameter CAP_ROUNDS        = 8,
    parameter DEFICIT_W         = 30
) (
    input wire clk,
    input wire rst_n,

    input wire [`DL_NCELLS*`DL_WEIGHT_W-1:0] cell_weight,
    input wire [             `DL_NCELLS-1:0] cell_in_flight,

    // Turn requests and the pick handed to the sequencer
    input  wire [`DL_NCELLS-1:0] turn_req,
    input  wire [`DL_NCELLS-1:0] turn_urgent,
    output wire                  pick_valid,
    output wire [`DL_CELL_W-1:0] pick_cell,
    input  wire                  pick_take,

    // Admitted tiles
    input wire                         tile_fire,
    input wire [       `DL_CELL_W-1:0] tile_cell,
    input wire [    `DL_SYMBOLS_W-1:0] tile_symbols,
    input wire [    `DL_STREAMS_W-1:0] tile_streams,
    input wire                         tile_fourth_cycle,
    input wire [`DL_BLOCK_TILES_W-1:0] tile_block_tiles,

    // REs leaving the search
    input wire                   racc_valid,
    input wire [ `DL_CELL_W-1:0] racc_cell,
    input wire [`DL_ITERS_W-1:0] racc_iters,

    output wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles
);

  localparam NCELLS = `DL_NCELLS;
  localparam CW = `DL_CELL_W;
  localparam WW = `DL_WEIGHT_W;
  localparam [`DL_STREAMS_W-1:0] MF_COLS = 16;
  localparam TILE_RES_W = 8;
  localparam RE_CYCLES_W = 3;
  localparam STREAM_BEATS_W = 2;
  localparam TILE_CYCLES_W = 10;
  localparam CHARGE_W = TILE_CYCLES_W + 3;
  localparam ACC_W = 20;
  localparam ROUND_W = 7;

  // Credit is kept in 1/840 of a charge unit per unit of weight
  localparam WEIGHT_LCM = 840;
  localparam RECIP_W = 10;
  localparam CREDIT_W = CHARGE_W + RECIP_W;

  // Tile's share of its block's dl_chan cycles, rounded up
  localparam [TILE_CYCLES_W-1:0] CHAN_SHARE_1 = CHAN_BLOCK_CYCLES;
  localparam [TILE_CYCLES_W-1:0] CHAN_SHARE_2 = (CHAN_BLOCK_CYCLES + 1) / 2;
  localparam [TILE_CYCLES_W-1:0] CHAN_SHARE_3 = (CHAN_BLOCK_CYCLES + 2) / 3;
  localparam [TILE_CYCLES_W-1:0] CHAN_SHARE_4 = (CHAN_BLOCK_CYCLES + 3) / 4;

  localparam [ACC_W:0] QUANTUM = QUANTUM_CYCLES * N_ENGINES;
  // Lead of an owed cell per unit of weight: half the cap, so that a cell
  // at the cap still ranks above every cell that has only just become owed
  localparam [CHARGE_W-1:0] LEAD_UNITS = QUANTUM_CYCLES * CAP_ROUNDS / 2 * N_ENGINES;
  localparam signed [DEFICIT_W+1:0] REFILL = QUANTUM_CYCLES * N_ENGINES * WEIGHT_LCM;
  localparam signed [DEFICIT_W+1:0] DEFICIT_CAP = REFILL * CAP_ROUNDS;
  localparam signed [DEFICIT_W+1:0] DEFICIT_FLOOR = -(2 ** (DEFICIT_W - 1));

  localparam [STREAM_BEATS_W-1:0] ONE_BEAT = 1;
  localparam [STREAM_BEATS_W-1:0] TWO_BEATS = 2;
  localparam [`DL_BLOCK_TILES_W-1:0] TWO_TILES = 2;
  localparam [`DL_BLOCK_TILES_W-1:0] THREE_TILES = 3;
  localparam [`DL_BLOCK_TILES_W-1:0] FOUR_TILES = 4;

  integer n;

  // Tile charge, stage 1: REs and dl_mf cycles per RE
  reg t1_valid_reg;
  reg [CW-1:0] t1_cell_reg;
  reg [TILE_RES_W-1:0] t1_res_reg;
  reg [RE_CYCLES_W-1:0] t1_re_cycles_reg;
  reg [TILE_CYCLES_W-1:0] t1_chan_reg;

  wire [TILE_RES_W-1:0] tile_symbols_wide = {{(TILE_RES_W - `DL_SYMBOLS_W) {1'b0}}, tile_symbols};
  wire [STREAM_BEATS_W-1:0] stream_beats = (tile_streams > MF_COLS) ? TWO_BEATS : ONE_BEAT;
  reg [TILE_CYCLES_W-1:0] chan_share;

  always @(*) begin
    case (tile_block_tiles)
      TWO_TILES: chan_share = CHAN_SHARE_2;
      THREE_TILES: chan_share = CHAN_SHARE_3;
      FOUR_TILES: chan_share = CHAN_SHARE_4;
      default: chan_share = CHAN_SHARE_1;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
      t1_cell_reg <= {CW{1'b0}};
      t1_res_reg <= {TILE_RES_W{1'b0}};
      t1_re_cycles_reg <= {RE_CYCLES_W{1'b0}};
      t1_chan_reg <= {TILE_CYCLES_W{1'b0}};
    end else begin
      t1_valid_reg <= tile_fire;
      if (tile_fire) begin
        t1_cell_reg <= tile_cell;
        // 12 REs per symbol, as eight plus four
        t1_res_reg <= (tile_symbols_wide << 3) + (tile_symbols_wide << 2);
        t1_re_cycles_reg <= {{(RE_CYCLES_W - STREAM_BEATS_W) {1'b0}}, stream_beats} + 1'b1 +
            {{(RE_CYCLES_W - 1) {1'b0}}, tile_fourth_cycle};
        t1_chan_reg <= chan_share;
      end
    end
  end

  // Stage 2: the larger of the dl_mf and dl_chan cycles
  wire [TILE_CYCLES_W:0] mf_cycles = t1_res_reg * t1_re_cycles_reg;
  wire [TILE_CYCLES_W:0] chan_cycles = {1'b0, t1_chan_reg};

  reg t2_valid_reg;
  reg [CW-1:0] t2_cell_reg;
  reg [TILE_CYCLES_W:0] t2_cycles_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_valid_reg  <= 1'b0;
      t2_cell_reg   <= {CW{1'b0}};
      t2_cycles_reg <= {(TILE_CYCLES_W + 1) {1'b0}};
    end else begin
      t2_valid_reg <= t1_valid_reg;
      if (t1_valid_reg) begin
        t2_cell_reg   <= t1_cell_reg;
        t2_cycles_reg <= (mf_cycles > chan_cycles) ? mf_cycles : chan_cycles;
      end
    end
  end

  // Iteration charge, one register stage
  reg r_valid_reg;
  reg [CW-1:0] r_cell_reg;
  reg [`DL_ITERS_W-1:0] r_iters_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_cell_reg  <= {CW{1'b0}};
      r_iters_reg <= {`DL_ITERS_W{1'b0}};
    end else begin
      r_valid_reg <= racc_valid;
      if (racc_valid) begin
        r_cell_reg  <= racc_cell;
        r_iters_reg <= racc_iters;
      end
    end
  end

  // Charges of this cycle in charge units, for the round accumulator
  wire [CHARGE_W-1:0] tile_units = t2_valid_reg ? t2_cycles_reg * N_ENGINES : {CHARGE_W{1'b0}};
  wire [CHARGE_W-1:0] iter_units = r_valid_reg ? {{(CHARGE_W - `DL_ITERS_W) {1'b0}}, r_iters_reg} :
      {CHARGE_W{1'b0}};

  reg [WW-1:0] weight_reg[0:NCELLS-1];
  reg [CREDIT_W-1:0] lead_reg[0:NCELLS-1];

  // 840/w. WEIGHT is 1 to 8, and any other value is never written into the
  // cell contexts.
  function [RECIP_W-1:0] reciprocal;
    input [WW-1:0] weight;
    begin
      case (weight)
        2: reciprocal = 420;
        3: reciprocal = 280;
        4: reciprocal = 210;
        5: reciprocal = 168;
        6: reciprocal = 140;
        7: reciprocal = 120;
        8: reciprocal = 105;
        default: reciprocal = WEIGHT_LCM;
      endcase
    end
  endfunction

  // Charges in credit, one register stage after the charge units
  wire [CREDIT_W-1:0] tile_product = t2_cycles_reg * N_ENGINES * reciprocal(
      weight_reg[t2_cell_reg]
  );
  wire [CREDIT_W-1:0] iter_product = r_iters_reg * reciprocal(weight_reg[r_cell_reg]);

  reg t3_valid_reg;
  reg [CW-1:0] t3_cell_reg;
  reg [CREDIT_W-1:0] t3_credit_reg;
  reg r2_valid_reg;
  reg [CW-1:0] r2_cell_reg;
  reg [CREDIT_W-1:0] r2_credit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t3_valid_reg  <= 1'b0;
      t3_cell_reg   <= {CW{1'b0}};
      t3_credit_reg <= {CREDIT_W{1'b0}};
      r2_valid_reg  <= 1'b0;
      r2_cell_reg   <= {CW{1'b0}};
      r2_credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      t3_valid_reg <= t2_valid_reg;
      if (t2_valid_reg) begin
        t3_cell_reg   <= t2_cell_reg;
        t3_credit_reg <= tile_product;
      end
      r2_valid_reg <= r_valid_reg;
      if (r_valid_reg) begin
        r2_cell_reg   <= r_cell_reg;
        r2_credit_reg <= iter_product;
      end
    end
  end

  // Credits, the round accumulator and the counters
  reg signed [DEFICIT_W-1:0] deficit_reg[0:NCELLS-1];
  reg [ACC_W-1:0] acc_reg;
  reg [`DL_COUNTER_W-1:0] cnt_cycles_reg[0:NCELLS-1];

  reg [ROUND_W-1:0] round_weight_reg;
  reg [ROUND_W-1:0] round_weight_next;
  reg [NCELLS-1:0] eligible;
  reg [NCELLS-1:0] urgent;

  // The round size follows the cells in flight one cycle late, which only
  // delays a refill by a cycle, to keep the weight sum off the credit path.
  always @(*) begin
    round_weight_next = {ROUND_W{1'b0}};
    for (n = 0; n < NCELLS; n = n + 1) begin
      if (cell_in_flight[n]) begin
        round_weight_next = round_weight_next + {{(ROUND_W - WW) {1'b0}}, weight_reg[n]};
      end
      eligible[n] = turn_req[n];
      urgent[n]   = turn_req[n] && turn_urgent[n];
    end
  end

  wire [ACC_W:0] round_units = round_weight_reg * QUANTUM;
  wire [ACC_W:0] acc_sum = {1'b0, acc_reg} + {{(ACC_W + 1 - CHARGE_W) {1'b0}}, tile_units} +
      {{(ACC_W + 1 - CHARGE_W) {1'b0}}, iter_units};
  wire refill = round_weight_reg != {ROUND_W{1'b0}} && acc_sum >= round_units;

  // A pick is offered only once every admitted tile has been charged
  wire charges_settled = !tile_fire && !t1_valid_reg && !t2_valid_reg && !t3_valid_reg;

  reg signed [DEFICIT_W+1:0] deficit_sum[0:NCELLS-1];

  always @(*) begin
    for (n = 0; n < NCELLS; n = n + 1) begin
      deficit_sum[n] = {{2{deficit_reg[n][DEFICIT_W-1]}}, deficit_reg[n]};
      if (refill) begin
        deficit_sum[n] = deficit_sum[n] + REFILL;
      end
      if (t3_valid_reg && t3_cell_reg == n[CW-1:0]) begin
        deficit_sum[n] = deficit_sum[n] -
            $signed({{(DEFICIT_W + 2 - CREDIT_W) {1'b0}}, t3_credit_reg});
      end
      if (r2_valid_reg && r2_cell_reg == n[CW-1:0]) begin
        deficit_sum[n] = deficit_sum[n] -
            $signed({{(DEFICIT_W + 2 - CREDIT_W) {1'b0}}, r2_credit_reg});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {ACC_W{1'b0}};
      round_weight_reg <= {ROUND_W{1'b0}};
      for (n = 0; n < NCELLS; n = n + 1) begin
        deficit_reg[n] <= {DEFICIT_W{1'b0}};
        weight_reg[n] <= {{(WW - 1) {1'b0}}, 1'b1};
        lead_reg[n] <= LEAD_UNITS * WEIGHT_LCM;
        cnt_cycles_reg[n] <= {`DL_COUNTER_W{1'b0}};
      end
    end else begin
      round_weight_reg <= round_weight_next;
      if (round_weight_reg == {ROUND_W{1'b0}}) begin
        acc_reg <= {ACC_W{1'b0}};
      end else if (refill) begin
        acc_reg <= acc_sum[ACC_W-1:0] - round_units[ACC_W-1:0];
      end else begin
        acc_reg <= acc_sum[ACC_W-1:0];
      end

      for (n = 0; n < NCELLS; n = n + 1) begin
        if (refill) begin
          weight_reg[n] <= cell_weight[n*WW+:WW];
          lead_reg[n]   <= LEAD_UNITS * reciprocal(cell_weight[n*WW+:WW]);
        end

        // An idle cell keeps neither credit nor debt
        if (!cell_in_flight[n]) begin
          deficit_reg[n] <= {DEFICIT_W{1'b0}};
        end else if (deficit_sum[n] > DEFICIT_CAP) begin
          deficit_reg[n] <= DEFICIT_CAP[DEFICIT_W-1:0];
        end else if (deficit_sum[n] < DEFICIT_FLOOR) begin
          deficit_reg[n] <= DEFICIT_FLOOR[DEFICIT_W-1:0];
        end else begin
          deficit_reg[n] <= deficit_sum[n][DEFICIT_W-1:0];
        end

        if (t2_valid_reg && t2_cell_reg == n[CW-1:0]) begin
          cnt_cycles_reg[n] <= cnt_cycles_reg[n] +
              {{(`DL_COUNTER_W - TILE_CYCLES_W - 1) {1'b0}}, t2_cycles_reg};
        end
      end
    end
  end

  // Pick: urgent first turns round robin, then the owed cells by credit less
  // their lead, then the most credit, with the cell after the last pick
  // winning ties. A cell with a negative credit has been served ahead of its
  // weight. Letting it win on credit alone bunched the turns of the heavy
  // cells, so it waits while an owed cell asks.
  reg [CW-1:0] pointer_reg;

  function [CW:0] round_robin;
    input [NCELLS-1:0] request;
    input [CW-1:0] pointer;
    integer step;
    reg [CW-1:0] index;
    begin
      round_robin = {1'b0, {CW{1'b0}}};
      for (step = NCELLS - 1; step >= 0; step = step - 1) begin
        index = pointer + step[CW-1:0];
        if (request[index]) begin
          round_robin = {1'b1, index};
        end
      end
    end
  endfunction

  localparam KEY_W = 1 + DEFICIT_W + CW;
  localparam LEVEL1_N = NCELLS / 2;
  localparam LEVEL2_N = NCELLS / 4;

  reg [KEY_W-1:0] key[0:NCELLS-1];
  reg [LEVEL1_N-1:0] level1_valid;
  reg [KEY_W-1:0] level1_key[0:LEVEL1_N-1];
  reg [CW-1:0] level1_cell[0:LEVEL1_N-1];
  reg [LEVEL2_N-1:0] level2_valid;
  reg [KEY_W-1:0] level2_key[0:LEVEL2_N-1];
  reg [CW-1:0] level2_cell[0:LEVEL2_N-1];
  reg best_valid;
  reg [CW-1:0] best_cell;
  reg [CW-1:0] distance;
  reg owed;
  reg [DEFICIT_W-1:0] rank;

  always @(*) begin
    for (n = 0; n < NCELLS; n = n + 1) begin
      distance = n[CW-1:0] - pointer_reg;
      owed = !deficit_reg[n][DEFICIT_W-1];
      rank = owed ? deficit_reg[n] - {{(DEFICIT_W - CREDIT_W) {1'b0}}, lead_reg[n]} : deficit_reg[n];
      key[n] = {owed, ~rank[DEFICIT_W-1], rank[DEFICIT_W-2:0], ~distance};
    end
    for (n = 0; n < LEVEL1_N; n = n + 1) begin
      level1_valid[n] = eligible[2*n] || eligible[2*n+1];
      if (eligible[2*n] && (!eligible[2*n+1] || key[2*n] > key[2*n+1])) begin
        level1_key[n]  = key[2*n];
        level1_cell[n] = {n[CW-2:0], 1'b0};
      end else begin
        level1_key[n]  = key[2*n+1];
        level1_cell[n] = {n[CW-2:0], 1'b1};
      end
    end

    for (n = 0; n < LEVEL2_N; n = n + 1) begin
      level2_valid[n] = level1_valid[2*n] || level1_valid[2*n+1];
      if (level1_valid[2*n] && (!level1_valid[2*n+1] || level1_key[2*n] > level1_key[2*n+1])) begin
        level2_key[n]  = level1_key[2*n];
        level2_cell[n] = level1_cell[2*n];
      end else begin
        level2_key[n]  = level1_key[2*n+1];
        level2_cell[n] = level1_cell[2*n+1];
      end
    end

    best_valid = level2_valid[0] || level2_valid[1];
    if (level2_valid[0] && (!level2_valid[1] || level2_key[0] > level2_key[1])) begin
      best_cell = level2_cell[0];
    end else begin
      best_cell = level2_cell[1];
    end
  end

  wire [CW:0] urgent_pick = round_robin(urgent, pointer_reg);

  reg pick_valid_reg;
  reg [CW-1:0] pick_cell_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
      pick_cell_reg  <= {CW{1'b0}};
      pointer_reg    <= {CW{1'b0}};
    end else begin
      if (pick_take) begin
        pointer_reg <= pick_cell_reg + {{(CW - 1) {1'b0}}, 1'b1};
      end
      pick_valid_reg <= charges_settled && !pick_take && (urgent_pick[CW] || best_valid);
      pick_cell_reg  <= urgent_pick[CW] ? urgent_pick[CW-1:0] : best_cell;
    end
  end

  assign pick_valid = pick_valid_reg;
  assign pick_cell  = pick_cell_reg;

  genvar c;
  generate
    for (c = 0; c < NCELLS; c = c + 1) begin : g_count
      assign cell_cnt_cycles[c*`DL_COUNTER_W+:`DL_COUNTER_W] = cnt_cycles_reg[c];
    end
  endgenerate

endmodule
