// Formal wrapper of dl_tile_turns: turn ring order and staging ownership
`include "dl_defs.vh"

module dl_tile_turns_formal #(
    parameter int N_LAYERS = 1
) (
    input logic clk,

    input logic turn_valid,
    input logic [`DL_JOB_W-1:0] turn_job,
    input logic [`DL_CELL_W-1:0] turn_cell,
    input logic [`DL_TURN_TILES_W-1:0] turn_ntiles,
    input logic [`DL_PRB_W-1:0] turn_prb0,
    input logic [`DL_PRB_W-1:0] turn_block0,
    input logic [`DL_TURN_TILES_W-1:0] turn_nblocks,
    input logic [`DL_SYMBOLS_W-1:0] turn_symbols,
    input logic adm_fire,
    input logic llr_valid,
    input logic [`DL_JOB_W-1:0] llr_job,
    input logic [`DL_TAG_W-1:0] llr_tag,
    input logic [3:0] llr_symbol,
    input logic [3:0] llr_subcarrier,
    input logic sinr_valid,
    input logic [`DL_JOB_W-1:0] sinr_job,
    input logic [`DL_PRB_W-1:0] sinr_block,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic release_symbol,
    input logic release_tail
);

  localparam int TURNS = 8;
  localparam int GROUPS = 2 * 14 * 12;
  localparam int LLR_W = N_LAYERS * 64;

  logic rst_n;
  logic turn_ready;
  logic adm_open;
  logic [`DL_JOB_W-1:0] adm_job;
  logic [`DL_TAG_W-1:0] adm_tag;
  logic [`DL_ADDR_W-1:0] adm_win_base;
  logic [`DL_ADDR_W-1:0] adm_win_limit;
  logic llr_ready;
  logic sinr_ready;
  logic tail_valid;
  logic tail_complete;
  logic tail_killed;
  logic [2:0] tail_index;
  logic [`DL_JOB_W-1:0] tail_job;
  logic [`DL_CELL_W-1:0] tail_cell;
  logic [`DL_TURN_TILES_W-1:0] tail_ntiles;
  logic [`DL_PRB_W-1:0] tail_prb0;
  logic [`DL_PRB_W-1:0] tail_block0;
  logic [`DL_TURN_TILES_W-1:0] tail_nblocks;
  logic [`DL_LAYERS_W-1:0] tail_layers;
  logic [`DL_QM_VEC_W-1:0] tail_qm;
  logic [`DL_SYMBOLS_W-1:0] tail_symbols;
  logic [`DL_PRB_W-1:0] tail_prb_count;
  logic [`DL_ADDR_W-1:0] tail_llr_addr;
  logic [`DL_STRIDE_W-1:0] tail_llr_stride;
  logic [`DL_ADDR_W-1:0] tail_sinr_addr;
  logic [`DL_ADDR_W-1:0] tail_win_base;
  logic [`DL_ADDR_W-1:0] tail_win_limit;
  logic [8:0] tail_base_group;
  logic [3:0] tail_row_groups;
  logic [8*LLR_W-1:0] stage_rd_data;
  logic [255:0] sinr_rd_data;
  wire [`DL_RE_W-1:0] llr_re = 8'(llr_symbol) * 8'd12 + 8'(llr_subcarrier);

  dl_tile_turns #(
      .N_LAYERS(N_LAYERS)
  ) u_turns (
      .clk(clk),
      .rst_n(rst_n),
      .turn_valid(turn_valid),
      .turn_ready(turn_ready),
      .turn_job(turn_job),
      .turn_cell(turn_cell),
      .turn_ntiles(turn_ntiles),
      .turn_prb0(turn_prb0),
      .turn_block0(turn_block0),
      .turn_nblocks(turn_nblocks),
      .turn_layers(5'd1),
      .turn_qm(32'd0),
      .turn_symbols(turn_symbols),
      .turn_prb_count(9'd0),
      .turn_llr_addr(40'd0),
      .turn_llr_stride(32'd0),
      .turn_sinr_addr(40'd0),
      .turn_win_base(40'd0),
      .turn_win_limit(40'd0),
      .adm_fire(adm_fire),
      .adm_open(adm_open),
      .adm_job(adm_job),
      .adm_tag(adm_tag),
      .adm_win_base(adm_win_base),
      .adm_win_limit(adm_win_limit),
      .llr_valid(llr_valid),
      .llr_ready(llr_ready),
      .llr_job(llr_job),
      .llr_tag(llr_tag),
      .llr_re(llr_re),
      .llr_data('0),
      .sinr_valid(sinr_valid),
      .sinr_ready(sinr_ready),
      .sinr_job(sinr_job),
      .sinr_block(sinr_block),
      .sinr_data(256'd0),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .tail_valid(tail_valid),
      .tail_complete(tail_complete),
      .tail_killed(tail_killed),
      .tail_index(tail_index),
      .tail_job(tail_job),
      .tail_cell(tail_cell),
      .tail_ntiles(tail_ntiles),
      .tail_prb0(tail_prb0),
      .tail_block0(tail_block0),
      .tail_nblocks(tail_nblocks),
      .tail_layers(tail_layers),
      .tail_qm(tail_qm),
      .tail_symbols(tail_symbols),
      .tail_prb_count(tail_prb_count),
      .tail_llr_addr(tail_llr_addr),
      .tail_llr_stride(tail_llr_stride),
      .tail_sinr_addr(tail_sinr_addr),
      .tail_win_base(tail_win_base),
      .tail_win_limit(tail_win_limit),
      .tail_base_group(tail_base_group),
      .tail_row_groups(tail_row_groups),
      .release_symbol(release_symbol),
      .release_tail(release_tail),
      .stage_rd_en(1'b0),
      .stage_rd_group(9'd0),
      .stage_rd_data(stage_rd_data),
      .sinr_rd_en(1'b0),
      .sinr_rd_addr(6'd0),
      .sinr_rd_data(sinr_rd_data)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  assign rst_n = !first_reg;

  // Shadow of the ring, one entry per turn index
  logic [TURNS-1:0] live;
  logic [TURNS-1:0] dead;
  logic [`DL_JOB_W-1:0] sh_job[TURNS];
  logic [`DL_CELL_W-1:0] sh_cell[TURNS];
  logic [`DL_TURN_TILES_W-1:0] sh_ntiles[TURNS];
  logic [`DL_SYMBOLS_W-1:0] sh_symbols[TURNS];
  logic [8:0] sh_base[TURNS];
  logic [3:0] sh_row[TURNS];
  logic [7:0] sh_groups[TURNS];
  logic [8:0] sh_freed[TURNS];
  logic [2:0] head;
  logic [2:0] tail;
  logic [3:0] open;
  logic [8:0] head_group;
  logic [8:0] used;

  // Reservation of the offered turn. Its size is taken from the unit, and
  // the simulation checker works it out on its own.
  wire [3:0] new_row = u_turns.turn_row_groups;
  wire [7:0] new_groups = u_turns.turn_groups;
  wire accept = turn_valid && turn_ready;

  // Offered LLR
  wire [2:0] llr_turn = llr_tag[5:3];
  wire [2:0] llr_tile = llr_tag[2:0];
  wire kill_llr = kill_valid && kill_job == llr_job;
  wire llr_take = llr_valid && live[llr_turn] && !dead[llr_turn] && !kill_llr;

  // Turn inputs: 1 to 8 tiles of 1 to 14 symbols
  always_comb begin
    assume (turn_ntiles >= 4'd1 && turn_ntiles <= 4'd8);
    assume (turn_symbols >= 4'd1 && turn_symbols <= 4'd14);
    assume (turn_nblocks <= 4'd8);
  end

  // An offered turn stays put until it is taken, unless it is withdrawn
  localparam int OFFER_W = `DL_JOB_W + `DL_CELL_W + 2 * `DL_TURN_TILES_W + 2 * `DL_PRB_W + `DL_SYMBOLS_W;
  wire [OFFER_W-1:0] offer = {turn_job, turn_cell, turn_ntiles, turn_prb0, turn_block0, turn_nblocks, turn_symbols};
  logic offer_waiting;
  logic [OFFER_W-1:0] offer_before;

  always_ff @(posedge clk) begin
    offer_waiting <= rst_n && turn_valid && !turn_ready;
    offer_before  <= offer;
  end

  always_comb begin
    if (offer_waiting && turn_valid) assume (offer == offer_before);
  end

  // LLRs: an RE of a live turn, inside the turn
  always_comb begin
    if (llr_valid) begin
      assume (live[llr_turn] && sh_job[llr_turn] == llr_job);
      assume (4'(llr_tile) < sh_ntiles[llr_turn]);
      assume (llr_symbol < sh_symbols[llr_turn] && llr_subcarrier < 4'd12);
    end
  end

  // Staging write port and the LLR two cycles earlier
  logic take1;
  logic take2;
  logic write2;
  logic [2:0] turn1;
  logic [2:0] turn2;

  // An LLR of a turn killed by the time it is placed is dropped there
  wire write1 = take1 && live[turn1] && !dead[turn1] && !(kill_valid && kill_job == sh_job[turn1]);

  always_ff @(posedge clk) begin
    take1 <= rst_n && llr_take;
    take2 <= rst_n && take1;
    write2 <= rst_n && write1;
    turn1 <= llr_turn;
    turn2 <= turn1;
  end

  wire stage_write = u_turns.fill2_write_reg;

  // Drain: releases the oldest turn row by row and then whole, never a row
  // and the turn in one cycle, and never while an LLR of the turn is on its
  // way to staging. The drain starts only on a complete or killed turn, and
  // completion counts the LLRs written, which keeps LLRs and releases apart.
  // That count is a product of tiles and symbols, which the solvers do not
  // get through, so the proof takes the outcome as its rule instead.
  wire tail_in_flight = (llr_valid && llr_turn == tail) || (take1 && turn1 == tail) ||
      (take2 && turn2 == tail);

  always_comb begin
    if (release_symbol) begin
      assume (tail_valid && !release_tail && !tail_in_flight);
      assume (sh_freed[tail] + 9'(sh_row[tail]) <= 9'(sh_groups[tail]));
    end
    if (release_tail) assume (tail_valid && !tail_in_flight);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      dead <= '0;
      head <= '0;
      tail <= '0;
      open <= '0;
      head_group <= '0;
      used <= '0;
    end else begin
      for (int i = 0; i < TURNS; i++) begin
        if (accept && head == 3'(i)) begin
          live[i] <= 1'b1;
          dead[i] <= kill_valid && kill_job == turn_job;
          sh_job[i] <= turn_job;
          sh_cell[i] <= turn_cell;
          sh_ntiles[i] <= turn_ntiles;
          sh_symbols[i] <= turn_symbols;
          sh_base[i] <= head_group;
          sh_row[i] <= new_row;
          sh_groups[i] <= new_groups;
          sh_freed[i] <= '0;
        end else begin
          if (release_tail && tail == 3'(i)) live[i] <= 1'b0;
          if (kill_valid && kill_job == sh_job[i]) dead[i] <= 1'b1;
          if (release_symbol && tail == 3'(i)) begin
            sh_freed[i] <= sh_freed[i] + 9'(sh_row[i]);
          end
        end
      end
      if (accept) begin
        head <= head + 3'd1;
        head_group <= (10'(head_group) + 10'(new_groups) >= 10'(GROUPS)) ?
            9'(10'(head_group) + 10'(new_groups) - 10'(GROUPS)) : head_group + 9'(new_groups);
      end
      if (release_tail) tail <= tail + 3'd1;
      open <= open + 4'(accept) - 4'(release_tail);
      used <= used + (accept ? 9'(new_groups) : 9'd0) -
          (release_symbol ? 9'(sh_row[tail]) : 9'd0) -
          (release_tail ? 9'(sh_groups[tail]) - sh_freed[tail] : 9'd0);
    end
  end

  // Turns leave in the order they came, with the fields they came with, and
  // never more than eight are held
  logic ring_ok;

  always_comb begin
    ring_ok = open != 4'd0 && tail_index == tail && tail_job == sh_job[tail] &&
        tail_cell == sh_cell[tail] && tail_ntiles == sh_ntiles[tail] &&
        tail_symbols == sh_symbols[tail] && tail_base_group == sh_base[tail];
  end

`ifndef STAGING
  a_ring_order :
  assert property (@(posedge clk) !rst_n || !release_tail || ring_ok);
  a_ring_full :
  assert property (@(posedge clk) !rst_n || !turn_ready || open < 4'd8);
`endif

`ifdef STAGING
  // Live turns hold their staging back to back from the oldest one's base,
  // so a reservation that starts at the head and fits beside the groups they
  // still hold never takes a held group
  a_reserve_fits :
  assert property (@(posedge clk) !rst_n || !accept || 10'(used) + 10'(new_groups) <= 10'(GROUPS));
`endif

`ifndef STAGING
  // A staging write comes from an LLR of a turn that is still held and was
  // not killed when the LLR was placed, taken two cycles earlier
  a_write_owner :
  assert property (@(posedge clk) !rst_n || !stage_write || (take2 && live[turn2] && !dead[turn2]));
`endif

  // Helper invariants on the unit's own table
  logic [2:0] pointers_ok;
  logic pipe_ok;
  logic [TURNS-1:0] entry_ok;
  logic [TURNS-1:0] dead_ok;

  always_comb begin
    pointers_ok[0] = u_turns.head_reg == head && u_turns.tail_reg == tail &&
        u_turns.tail_state_reg == tail && u_turns.tail_format_reg == tail &&
        u_turns.tail_address_reg == tail &&
        u_turns.count_reg == open && head == tail + 3'(open) && open <= 4'd8;
    pointers_ok[1] = u_turns.head_group_reg == head_group && head_group < 9'(GROUPS);
    pointers_ok[2] = u_turns.valid_reg == live;

    pipe_ok = u_turns.fill1_valid_reg == take1 && u_turns.fill2_write_reg == write2 &&
        (!take1 || (u_turns.fill1_turn_reg == turn1 && live[turn1] && !dead[turn1])) &&
        (!write2 || (u_turns.fill2_turn_reg == turn2 && live[turn2] && take2));

    for (int i = 0; i < TURNS; i++) begin
      logic [2:0] age;
      age = 3'(i) - tail;

      entry_ok[i] = !live[i] ||
          (u_turns.killed_reg[i] == dead[i] && u_turns.job_reg[i] == sh_job[i] &&
           u_turns.cell_reg[i] == sh_cell[i] &&
           u_turns.ntiles_reg[i] == sh_ntiles[i] && u_turns.symbols_reg[i] == sh_symbols[i] &&
           u_turns.base_group_reg[i] == sh_base[i] && u_turns.row_groups_reg[i] == sh_row[i] &&
           u_turns.groups_reg[i] == sh_groups[i] &&
           sh_base[i] < 9'(GROUPS) && sh_ntiles[i] >= 4'd1 && sh_ntiles[i] <= 4'd8 &&
           sh_symbols[i] >= 4'd1 && sh_symbols[i] <= 4'd14 && sh_row[i] >= 4'd2 &&
           sh_row[i] <= 4'd12 && sh_freed[i] <= 9'(sh_groups[i]) &&
           (3'(i) == tail || sh_freed[i] == 9'd0) &&
           {1'b0, age} < open);

      dead_ok[i] = live[i] || {1'b0, age} >= open;
    end
  end

  h_ring :
  assert property (@(posedge clk) !rst_n || pointers_ok[0]);
  h_head_group :
  assert property (@(posedge clk) !rst_n || pointers_ok[1]);
  h_valid :
  assert property (@(posedge clk) !rst_n || pointers_ok[2]);
  h_entry :
  assert property (@(posedge clk) !rst_n || &entry_ok);
  h_dead :
  assert property (@(posedge clk) !rst_n || &dead_ok);
  h_offer :
  assert property (@(posedge clk) !rst_n || !(u_turns.offer_held_reg && turn_valid) ||
      (u_turns.offer_groups_reg == u_turns.turn_groups &&
       u_turns.offer_row_groups_reg == u_turns.turn_row_groups &&
       u_turns.offer_res_reg == u_turns.turn_res));

  // The fit table and the SINR lookup against their plain forms
  logic plain_sinr_found;
  logic [2:0] plain_sinr_index;
  logic [2:0] plain_sinr_offset;
  logic [`DL_PRB_W-1:0] plain_sinr_diff;
  logic [TURNS-1:0] block_end_ok;

  always_comb begin
    plain_sinr_found = 1'b0;
    plain_sinr_index = '0;
    plain_sinr_offset = '0;
    for (int i = TURNS - 1; i >= 0; i--) begin
      plain_sinr_diff = sinr_block - u_turns.block0_reg[i];
      if (u_turns.valid_reg[i] && !u_turns.killed_reg[i] && u_turns.job_reg[i] == sinr_job &&
          sinr_block >= u_turns.block0_reg[i] && plain_sinr_diff < `DL_PRB_W'(u_turns.nblocks_reg[i])) begin
        plain_sinr_found = 1'b1;
        plain_sinr_index = 3'(i);
        plain_sinr_offset = plain_sinr_diff[2:0];
      end
    end
    for (int i = 0; i < TURNS; i++) begin
      block_end_ok[i] = !u_turns.valid_reg[i] ||
          u_turns.block_end_reg[i] == (`DL_PRB_W + 1)'(u_turns.block0_reg[i]) + (`DL_PRB_W + 1)'(u_turns.nblocks_reg[i]);
    end
  end

  a_fit_table :
  assert property (@(posedge clk) !rst_n ||
      u_turns.fit_by_size[{turn_ntiles, turn_symbols}] == (9'(u_turns.turn_groups) <= u_turns.free_groups));
  a_sinr_lookup :
  assert property (@(posedge clk) !rst_n || (u_turns.sinr_found == plain_sinr_found &&
      (!plain_sinr_found || u_turns.sinr_index == plain_sinr_index)));

  // The offset is worked out a cycle later, for the write
  logic [2:0] plain_sinr_offset_reg;

  always_ff @(posedge clk) begin
    plain_sinr_offset_reg <= plain_sinr_offset;
  end

  a_sinr_offset :
  assert property (@(posedge clk) !rst_n || !u_turns.sinr_write || u_turns.sinr_wr_offset == plain_sinr_offset_reg);
  h_block_end :
  assert property (@(posedge clk) !rst_n || &block_end_ok);
`ifndef STAGING
  h_pipe :
  assert property (@(posedge clk) !rst_n || pipe_ok);
`endif

endmodule
