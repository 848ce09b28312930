// Formal wrapper of dl_jobq_sched: an urgent first turn is picked within a bound
`include "dl_defs.vh"

module dl_jobq_sched_formal #(
    parameter int N_ENGINES = 1
) (
    input logic clk,
    input logic [`DL_CELL_W-1:0] track_cell,
    input logic [`DL_NCELLS*`DL_WEIGHT_W-1:0] cell_weight,
    input logic [`DL_NCELLS-1:0] cell_in_flight,
    input logic [`DL_NCELLS-1:0] turn_req,
    input logic [`DL_NCELLS-1:0] turn_urgent,
    input logic seq_idle,
    input logic tile_fire,
    input logic [`DL_CELL_W-1:0] tile_cell,
    input logic [`DL_SYMBOLS_W-1:0] tile_symbols,
    input logic [`DL_STREAMS_W-1:0] tile_streams,
    input logic tile_fourth_cycle,
    input logic [`DL_BLOCK_TILES_W-1:0] tile_block_tiles,
    input logic racc_valid,
    input logic [`DL_CELL_W-1:0] racc_cell,
    input logic [`DL_ITERS_W-1:0] racc_iters
);

  localparam int NCELLS = `DL_NCELLS;

  // Cycles the scheduler may take to offer a pick once the sequencer is idle
  // and the last tile has gone: three charge stages and the pick register.
  localparam int OFFER_CYCLES = 4;

  logic rst_n;
  logic pick_valid;
  logic [`DL_CELL_W-1:0] pick_cell;
  logic pick_take;
  logic [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles;

  dl_jobq_sched #(
      .N_ENGINES(N_ENGINES)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cell_weight(cell_weight),
      .cell_in_flight(cell_in_flight),
      .turn_req(turn_req),
      .turn_urgent(turn_urgent),
      .pick_valid(pick_valid),
      .pick_cell(pick_cell),
      .pick_take(pick_take),
      .tile_fire(tile_fire),
      .tile_cell(tile_cell),
      .tile_symbols(tile_symbols),
      .tile_streams(tile_streams),
      .tile_fourth_cycle(tile_fourth_cycle),
      .tile_block_tiles(tile_block_tiles),
      .racc_valid(racc_valid),
      .racc_cell(racc_cell),
      .racc_iters(racc_iters),
      .cell_cnt_cycles(cell_cnt_cycles)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  assign rst_n = !first_reg;

  // Tracked cell, fixed for the run
  logic [`DL_CELL_W-1:0] track_cell_reg;

  always_ff @(posedge clk) track_cell_reg <= track_cell;

  // The sequencer of dl_jobq takes a pick in every idle cycle in which the
  // picked cell still asks, admits tiles only while it runs a turn, and
  // stays idle until it takes the next pick
  assign pick_take = seq_idle && pick_valid && turn_req[pick_cell];

  // The tracked cell asks for its urgent first turn until the turn is taken,
  // and no cell withdraws a request before its turn is taken. A request of a
  // killed job is withdrawn in the design, which the proof leaves out.
  wire waiting = turn_req[track_cell] && turn_urgent[track_cell];
  wire served = pick_take && pick_cell == track_cell;
  wire [NCELLS-1:0] taken = pick_take ? (NCELLS'(1) << pick_cell) : '0;
  logic waiting_reg;
  logic seq_idle_reg;
  logic pick_take_reg;
  logic [NCELLS-1:0] held_reg;

  always_ff @(posedge clk) begin
    waiting_reg <= rst_n && waiting && !served;
    seq_idle_reg <= rst_n && seq_idle;
    pick_take_reg <= pick_take;
    held_reg <= rst_n ? turn_req & ~taken : '0;
  end

  always_comb begin
    if (!first_reg) begin
      assume (track_cell == track_cell_reg);
      assume (!tile_fire || !seq_idle);
      assume (!waiting_reg || waiting);
      assume ((held_reg & ~turn_req) == '0);
      assume (!seq_idle_reg || pick_take_reg || seq_idle);
    end
  end

  // Turns of other cells and idle cycles of the sequencer while the tracked
  // cell waits
  logic [4:0] passed;
  logic [7:0] idle_waited;
  logic [3:0] idle_run;
  logic [3:0] idle_for;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || served) begin
      passed <= '0;
      idle_waited <= '0;
    end else begin
      if (pick_take) passed <= passed + 5'd1;
      if (seq_idle && !pick_take) idle_waited <= idle_waited + 8'd1;
    end
    if (!rst_n || !seq_idle || pick_take || !waiting) idle_run <= '0;
    else if (idle_run != 4'hF) idle_run <= idle_run + 4'd1;
    if (!rst_n || !seq_idle || pick_take) idle_for <= '0;
    else if (idle_for != 4'hF) idle_for <= idle_for + 4'd1;
  end

  // Every other cell's turn goes ahead at most once, and one pick made just
  // before the request may still be taken
  a_passed :
  assert property (@(posedge clk) first_reg || passed <= 5'(NCELLS));

  // An idle sequencer waits for a pick at most OFFER_CYCLES cycles per turn
  a_idle_run :
  assert property (@(posedge clk) first_reg || !waiting_reg || idle_run <= 4'(OFFER_CYCLES));
  a_idle_bounded :
  assert property (@(posedge clk) first_reg ||
      idle_waited <= 8'(OFFER_CYCLES * (NCELLS + 1)));

  // Helper invariants for the induction: the offered pick is the round-robin
  // winner among urgent cells, which are never behind the tracked one, and
  // the charge stages empty while the sequencer idles
  logic [`DL_CELL_W-1:0] pointer;
  logic [`DL_CELL_W-1:0] track_distance;
  logic [`DL_CELL_W-1:0] pick_distance;

  always_comb begin
    pointer = u_sched.pointer_reg;
    track_distance = track_cell - pointer;
    pick_distance = pick_cell - pointer;
  end

  h_order :
  assert property (@(posedge clk) first_reg || !waiting_reg ||
      (passed + 5'(track_distance) <= 5'(NCELLS) &&
       (!pick_valid || pick_cell == track_cell || pick_distance < track_distance)));
  h_settle :
  assert property (@(posedge clk) first_reg ||
      ((idle_for < 4'd1 || !u_sched.t1_valid_reg) && (idle_for < 4'd2 || !u_sched.t2_valid_reg) &&
       (idle_for < 4'd3 || !u_sched.t3_valid_reg) && (idle_for == 4'd0 || seq_idle_reg) &&
       idle_run <= idle_for));
  h_idle_total :
  assert property (@(posedge clk) first_reg || !waiting_reg ||
      idle_waited <= 8'(OFFER_CYCLES) * 8'(passed) + 8'(idle_run));

endmodule
