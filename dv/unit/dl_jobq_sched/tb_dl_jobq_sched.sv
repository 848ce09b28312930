// dl_jobq_sched unit testbench: turn order and charge shares of backlogged cells
`include "dl_defs.vh"

module tb_dl_jobq_sched;

  localparam int NCELLS = `DL_NCELLS;
  localparam int N_ENGINES = 4;
  localparam int WINDOW = 333_000;
  localparam int SAMPLE = 5_000;
  localparam int WARMUP = 60_000;
  localparam real LIMIT_POINTS = 2.0;
  localparam int QUANTUM = 64;
  localparam int CREDIT_CAP = 512;
  // Bound runs hold windows of up to ten million cycles
  localparam int LONG_RUN = 10_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  logic [NCELLS*`DL_WEIGHT_W-1:0] cell_weight;
  logic [NCELLS-1:0] cell_in_flight;
  logic [NCELLS-1:0] turn_req;
  logic [NCELLS-1:0] turn_urgent;
  logic pick_valid;
  logic [`DL_CELL_W-1:0] pick_cell;
  logic pick_wanted;
  logic pick_take;
  logic tile_fire;
  logic [`DL_CELL_W-1:0] tile_cell;
  logic [`DL_SYMBOLS_W-1:0] tile_symbols;
  logic [`DL_STREAMS_W-1:0] tile_streams;
  logic tile_fourth_cycle;
  logic [`DL_BLOCK_TILES_W-1:0] tile_block_tiles;
  logic racc_valid;
  logic [`DL_CELL_W-1:0] racc_cell;
  logic [`DL_ITERS_W-1:0] racc_iters;
  logic [NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles;

  dl_jobq_sched #(
      .N_ENGINES(N_ENGINES),
      .CHAN_BLOCK_CYCLES(416)
  ) dut (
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

  // Job shape of each cell
  int weight[NCELLS];
  int symbols[NCELLS];
  int streams[NCELLS];
  int fourth[NCELLS];
  int block_tiles[NCELLS];
  int iters_per_re[NCELLS];
  bit active[NCELLS];
  bit urgent[NCELLS];

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(string text);
    errors++;
    $display("ERROR %0d: %s", cycle, text);
  endtask

  // Expected tile charge from the interface specification
  function automatic int tile_cycles(int c);
    int chan;
    int mf;
    chan = (416 + block_tiles[c] - 1) / block_tiles[c];
    mf = symbols[c] * 12 * ((streams[c] + 15) / 16 + 1 + fourth[c]);
    return (mf > chan) ? mf : chan;
  endfunction

  // Iteration counts of REs that have left the search
  longint iters_done[NCELLS];
  int pending_cell[$];
  int pending_iters[$];
  longint pending_time[$];

  // Turn sequencer: eight tiles per turn at the pace of the busiest resource
  int turns[NCELLS];
  int turn_log[$];
  bit seq_busy = 1'b0;
  int seq_cell = 0;
  int seq_tile = 0;
  int wait_cycles = 0;
  bit stop = 1'b0;

  assign pick_wanted = !seq_busy && !stop;
  assign pick_take = pick_wanted && pick_valid && turn_req[pick_cell];

  always_comb begin
    for (int c = 0; c < NCELLS; c++) begin
      cell_weight[c*`DL_WEIGHT_W+:`DL_WEIGHT_W] = weight[c][`DL_WEIGHT_W-1:0];
      cell_in_flight[c] = active[c];
      turn_req[c] = active[c];
      turn_urgent[c] = urgent[c];
    end
  end

  always @(posedge clk) begin
    tile_fire  <= 1'b0;
    racc_valid <= 1'b0;
    if (rst_n) begin
      if (pick_take) begin
        seq_busy <= 1'b1;
        seq_cell <= pick_cell;
        seq_tile <= 0;
        wait_cycles <= 0;
        turns[pick_cell]++;
        turn_log.push_back(pick_cell);
      end else if (seq_busy) begin
        if (wait_cycles > 0) begin
          wait_cycles <= wait_cycles - 1;
        end else begin
          int service;
          int search;
          service = tile_cycles(seq_cell);
          search = symbols[seq_cell] * 12 * iters_per_re[seq_cell] / N_ENGINES;
          if (search > service) service = search;
          tile_fire <= 1'b1;
          tile_cell <= seq_cell[`DL_CELL_W-1:0];
          tile_symbols <= symbols[seq_cell][`DL_SYMBOLS_W-1:0];
          tile_streams <= streams[seq_cell][`DL_STREAMS_W-1:0];
          tile_fourth_cycle <= fourth[seq_cell][0];
          tile_block_tiles <= block_tiles[seq_cell][`DL_BLOCK_TILES_W-1:0];
          for (int r = 0; r < symbols[seq_cell] * 12; r++) begin
            pending_cell.push_back(seq_cell);
            pending_iters.push_back(iters_per_re[seq_cell]);
            pending_time.push_back(cycle + 2000 + r * service / (symbols[seq_cell] * 12));
          end
          wait_cycles <= service - 1;
          if (seq_tile == 7) seq_busy <= 1'b0;
          seq_tile <= seq_tile + 1;
        end
      end

      // REs leave the search in order, one per cycle at most
      if (pending_time.size() != 0 && pending_time[0] <= cycle) begin
        racc_valid <= 1'b1;
        racc_cell  <= pending_cell[0][`DL_CELL_W-1:0];
        racc_iters <= pending_iters[0][`DL_ITERS_W-1:0];
        iters_done[pending_cell[0]] += pending_iters[0];
        void'(pending_cell.pop_front());
        void'(pending_iters.pop_front());
        void'(pending_time.pop_front());
      end
    end
  end

  // Combined charge of every cell, sampled for the window check
  real charge_samples[$][NCELLS];
  longint sample_time[$];

  function automatic real combined(int c);
    return real'(cell_cnt_cycles[c*`DL_COUNTER_W+:`DL_COUNTER_W]) + real'(iters_done[c]) / N_ENGINES;
  endfunction

  task automatic run_scenario(string name, int cycles);
    real sample[NCELLS];
    real worst = 0.0;
    int worst_cell = 0;
    int weight_sum = 0;
    charge_samples.delete();
    sample_time.delete();
    turn_log.delete();
    for (int c = 0; c < NCELLS; c++) begin
      turns[c] = 0;
      if (active[c]) weight_sum += weight[c];
    end
    repeat (WARMUP) @(posedge clk);
    for (int t = 0; t < cycles; t += SAMPLE) begin
      for (int c = 0; c < NCELLS; c++) sample[c] = combined(c);
      charge_samples.push_back(sample);
      repeat (SAMPLE) @(posedge clk);
    end

    // Every window of two slots
    for (int first = 0; first + WINDOW / SAMPLE < charge_samples.size(); first++) begin
      int last = first + WINDOW / SAMPLE;
      real total = 0.0;
      for (int c = 0; c < NCELLS; c++) total += charge_samples[last][c] - charge_samples[first][c];
      for (int c = 0; c < NCELLS; c++) begin
        real share;
        real target;
        real deviation;
        if (!active[c]) continue;
        share = 100.0 * (charge_samples[last][c] - charge_samples[first][c]) / total;
        target = 100.0 * weight[c] / weight_sum;
        deviation = (share > target) ? share - target : target - share;
        if (deviation > worst) begin
          worst = deviation;
          worst_cell = c;
        end
        if (deviation > LIMIT_POINTS) begin
          error($sformatf("%s: cell %0d share %.2f%% against %.2f%% in window %0d", name, c, share,
                          target, first));
        end
      end
    end
    checks++;
    $display("%s: worst share deviation %.2f points (cell %0d) over %0d windows of %0d cycles",
             name, worst, worst_cell, charge_samples.size() - WINDOW / SAMPLE, WINDOW);
  endtask

  // Deviation bound of the interface specification in cycles,
  // w*(A + 3*Q) + 3*w*K/sum(w) + (1 - w/sum(w))*(L + 2*P)
  function automatic real deviation_bound(int c);
    real iteration_part = 8.0 * symbols[c] * 12 * iters_per_re[c] / N_ENGINES;
    real largest_turn = 8.0 * tile_cycles(c) + iteration_part;
    real largest_tile = 0.0;
    real share;
    int weight_sum = 0;
    for (int k = 0; k < NCELLS; k++) begin
      if (!active[k]) continue;
      weight_sum += weight[k];
      if (tile_cycles(k) + iters_per_re[k] / real'(N_ENGINES) > largest_tile) begin
        largest_tile = tile_cycles(k) + iters_per_re[k] / real'(N_ENGINES);
      end
    end
    share = real'(weight[c]) / weight_sum;
    return real'(weight[c]) * (CREDIT_CAP + 3 * QUANTUM) + 3.0 * share * largest_tile +
        (1.0 - share) * (largest_turn + 2.0 * iteration_part);
  endfunction

  // Every window between two samples, the whole run included, against the deviation bound
  task automatic run_bound(string name, int cycles);
    real sample[NCELLS];
    real worst = 0.0;
    int worst_cell = 0;
    int weight_sum = 0;
    int windows = 0;
    charge_samples.delete();
    for (int c = 0; c < NCELLS; c++) if (active[c]) weight_sum += weight[c];
    repeat (WARMUP) @(posedge clk);
    for (int t = 0; t <= cycles; t += SAMPLE) begin
      for (int c = 0; c < NCELLS; c++) sample[c] = combined(c);
      charge_samples.push_back(sample);
      repeat (SAMPLE) @(posedge clk);
    end

    for (int first = 0; first < charge_samples.size(); first++) begin
      for (int last = first + 1; last < charge_samples.size(); last++) begin
        real total = 0.0;
        windows++;
        for (int c = 0; c < NCELLS; c++) total += charge_samples[last][c] - charge_samples[first][c];
        for (int c = 0; c < NCELLS; c++) begin
          real deviation;
          real ratio;
          if (!active[c]) continue;
          deviation = charge_samples[last][c] - charge_samples[first][c] - total * weight[c] / weight_sum;
          if (deviation < 0.0) deviation = -deviation;
          ratio = deviation / deviation_bound(c);
          if (ratio > worst) begin
            worst = ratio;
            worst_cell = c;
          end
          if (ratio > 1.0 && errors < 20) begin
            error($sformatf("%s: weight-%0d cell %0d off its share by %.0f cycles of %.0f against a bound of %.0f, samples %0d to %0d",
                            name, weight[c], c, deviation, total, deviation_bound(c), first, last));
          end
        end
      end
    end

    // Whole run
    begin
      real total = 0.0;
      int last = charge_samples.size() - 1;
      for (int c = 0; c < NCELLS; c++) total += charge_samples[last][c] - charge_samples[0][c];
      for (int c = 0; c < NCELLS; c++) begin
        if (!active[c]) continue;
        $display("%s: weight %0d, %.0f cycles charged, %.0f expected", name, weight[c],
                 charge_samples[last][c] - charge_samples[0][c], total * weight[c] / weight_sum);
      end
    end
    checks++;
    $display("%s: worst deviation %.2f of its bound (cell %0d, weight %0d) over %0d windows", name, worst,
             worst_cell, weight[worst_cell], windows);
  endtask

  task automatic set_cell(int c, int w, int sym, int str, int tp4, int blk, int iters);
    weight[c] = w;
    symbols[c] = sym;
    streams[c] = str;
    fourth[c] = tp4;
    block_tiles[c] = blk;
    iters_per_re[c] = iters;
    active[c] = 1'b1;
  endtask

  task automatic stop_and_drain();
    stop = 1'b1;
    while (seq_busy || pending_time.size() != 0) @(posedge clk);
    for (int c = 0; c < NCELLS; c++) active[c] = 1'b0;
    repeat (20) @(posedge clk);
    stop = 1'b0;
  endtask

  initial begin
    for (int c = 0; c < NCELLS; c++) begin
      set_cell(c, 1, 12, 32, 0, 1, 0);
      active[c] = 1'b0;
      iters_done[c] = 0;
    end
    tile_fire = 1'b0;
    racc_valid = 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // The odd-weight run is an entry of its own (+odd_weights)
    if (!$test$plusargs("odd_weights")) begin
      // Two cells weighted 2:1 take turns 2:1, and the lighter one never twice in a row
      set_cell(0, 2, 12, 32, 0, 1, 0);
      set_cell(1, 1, 12, 32, 0, 1, 0);
      run_scenario("weights 2:1", 700_000);
      begin
        int difference;
        difference = turns[0] - 2 * turns[1];
        if (difference > 2 || difference < -2) begin
          error($sformatf("weights 2:1: %0d and %0d turns", turns[0], turns[1]));
        end
        for (int k = 1; k < turn_log.size(); k++) begin
          if (turn_log[k] == 1 && turn_log[k-1] == 1) error("weights 2:1: cell 1 served twice in a row");
        end
        $display("weights 2:1: %0d and %0d turns", turns[0], turns[1]);
        checks++;
      end
      stop_and_drain();

      // Eight cells 4:2:1:1:1:1:1:1 of one shape
      set_cell(0, 4, 12, 32, 0, 1, 0);
      set_cell(1, 2, 12, 32, 0, 1, 0);
      for (int c = 2; c < NCELLS; c++) set_cell(c, 1, 12, 32, 0, 1, 0);
      run_scenario("equal shapes", 1_000_000);

      // A cell coming out of idle takes the next turn ahead of the backlogged cells
      active[NCELLS-1] = 1'b0;
      repeat (50_000) @(posedge clk);
      active[NCELLS-1] = 1'b1;
      urgent[NCELLS-1] = 1'b1;
      @(posedge clk iff pick_take);
      urgent[NCELLS-1] = 1'b0;
      checks++;
      if (pick_cell != NCELLS - 1) error($sformatf("urgent first turn went to cell %0d", pick_cell));
      stop_and_drain();

      // The weight-4 cell searches pure noise at 16 iterations per RE
      set_cell(0, 4, 12, 32, 0, 1, 16);
      set_cell(1, 2, 12, 32, 0, 1, 2);
      for (int c = 2; c < NCELLS; c++) set_cell(c, 1, 12, 32, 0, 1, 2);
      run_scenario("noisy weight-4 cell", 1_000_000);
      stop_and_drain();

      // A weight-1 cell searching noise beside light cells
      set_cell(0, 4, 12, 32, 0, 1, 1);
      set_cell(1, 2, 12, 32, 0, 1, 1);
      for (int c = 2; c < NCELLS - 1; c++) set_cell(c, 1, 12, 32, 0, 1, 1);
      set_cell(NCELLS - 1, 1, 12, 32, 0, 1, 16);
      run_scenario("noisy weight-1 cell", 1_000_000);
      stop_and_drain();

      // Mixed shapes: 6 and 12 symbols, blocks of 1, 2 and 4 tiles, 16 and 32 streams
      set_cell(0, 4, 6, 32, 0, 1, 0);
      set_cell(1, 2, 12, 32, 1, 4, 4);
      set_cell(2, 1, 6, 16, 0, 2, 8);
      set_cell(3, 1, 12, 16, 0, 4, 0);
      set_cell(4, 1, 6, 32, 1, 2, 0);
      set_cell(5, 1, 12, 32, 0, 1, 2);
      set_cell(6, 1, 6, 32, 0, 1, 0);
      set_cell(7, 1, 12, 32, 0, 1, 16);
      run_scenario("mixed shapes", 1_000_000);
      stop_and_drain();

      // Every weight WEIGHT can take
      for (int c = 0; c < NCELLS; c++) set_cell(c, c + 1, 12, 32, 0, 1, 0);
      run_bound("weights 1 to 8", LONG_RUN);
      stop_and_drain();

    end else begin
      // Odd weights with mixed shapes and searches
      set_cell(0, 3, 12, 32, 0, 1, 2);
      set_cell(1, 5, 6, 32, 1, 4, 1);
      set_cell(2, 7, 12, 16, 0, 2, 3);
      set_cell(3, 3, 6, 16, 0, 1, 0);
      set_cell(4, 5, 12, 32, 0, 1, 1);
      set_cell(5, 7, 6, 32, 0, 2, 2);
      set_cell(6, 6, 12, 32, 1, 1, 0);
      set_cell(7, 1, 12, 16, 0, 4, 4);
      run_bound("odd weights", LONG_RUN);
      stop_and_drain();
    end

    $display("%0d passed, %0d failed", (errors == 0) ? checks : 0, (errors == 0) ? 0 : checks);
    $finish;
  end

  // Watchdog
  initial begin
    #(3 * 64'd25_000_000);
    $display("ERROR watchdog");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
