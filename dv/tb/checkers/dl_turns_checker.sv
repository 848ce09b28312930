// Bound assertions of dl_tile_turns: turn ring order and staging ownership
`include "dl_defs.vh"
`default_nettype none

module dl_turns_checker (
    input logic clk,
    input logic rst_n,
    input logic turn_valid,
    input logic turn_ready,
    input logic [`DL_JOB_W-1:0] turn_job,
    input logic [`DL_TURN_TILES_W-1:0] turn_ntiles,
    input logic [`DL_SYMBOLS_W-1:0] turn_symbols,
    input logic [2:0] tail_index,
    input logic [`DL_JOB_W-1:0] tail_job,
    input logic [`DL_TURN_TILES_W-1:0] tail_ntiles,
    input logic [`DL_SYMBOLS_W-1:0] tail_symbols,
    input logic [8:0] tail_base_group,
    input logic [3:0] tail_row_groups,
    input logic release_symbol,
    input logic release_tail,
    input logic [`DL_STAGE_BANKS-1:0] stage_write,
    input logic [8:0] stage_group[`DL_STAGE_BANKS],
    input logic [2:0] stage_turn,
    input logic sinr_take,
    input logic [2:0] sinr_turn,
    input logic [2:0] sinr_offset
);

  localparam int TURNS = 8;
  localparam int GROUPS = 2 * 14 * 12;

  // Turns as accepted, by ring position
  logic [`DL_JOB_W-1:0] job[TURNS];
  logic [`DL_TURN_TILES_W-1:0] ntiles[TURNS];
  logic [`DL_SYMBOLS_W-1:0] symbols[TURNS];
  logic [8:0] base[TURNS];
  logic [2:0] head;
  logic [2:0] tail;
  int open;
  int head_group;

  // Blocks of each turn whose SINR record has been taken
  logic [`DL_TURN_TILES-1:0] sinr_seen[TURNS];

  // Staging groups, each with the ring position of the turn holding it
  logic [GROUPS-1:0] held;
  logic [2:0] owner[GROUPS];
  int freed;

  wire accept = turn_valid && turn_ready;
  wire [3:0] row = 4'((int'(turn_ntiles) * 12 + 7) / 8);
  int groups;
  int overlap;

  always_comb begin
    groups  = int'(turn_symbols) * int'(row);
    overlap = 0;
    for (int g = 0; g < groups; g++) if (held[(head_group+g)%GROUPS]) overlap++;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      open <= 0;
      head_group <= 0;
      held <= '0;
      freed <= 0;
    end else begin
      if (release_symbol) begin
        for (int g = 0; g < int'(tail_row_groups); g++) held[(int'(tail_base_group)+freed+g)%GROUPS] <= 1'b0;
        freed <= freed + int'(tail_row_groups);
      end
      if (release_tail) begin
        for (int g = freed; g < int'(tail_symbols) * int'(tail_row_groups); g++)
          held[(int'(tail_base_group)+g)%GROUPS] <= 1'b0;
        freed <= 0;
        tail  <= tail + 3'd1;
      end
      if (sinr_take) sinr_seen[sinr_turn][sinr_offset] <= 1'b1;
      if (accept) begin
        sinr_seen[head] <= '0;
        job[head] <= turn_job;
        ntiles[head] <= turn_ntiles;
        symbols[head] <= turn_symbols;
        base[head] <= 9'(head_group);
        for (int g = 0; g < groups; g++) begin
          held[(head_group+g)%GROUPS]  <= 1'b1;
          owner[(head_group+g)%GROUPS] <= head;
        end
        head <= head + 3'd1;
        head_group <= (head_group + groups) % GROUPS;
      end
      open <= open + int'(accept) - int'(release_tail);
    end
  end

  // Turns leave in the order they came, with the fields they came with, and
  // at most eight are held
  a_turn_order :
  assert property (@(posedge clk) disable iff (!rst_n) release_tail |->
      open > 0 && tail_index == tail && tail_job == job[tail] && tail_ntiles == ntiles[tail] &&
      tail_symbols == symbols[tail] && tail_base_group == base[tail]);
  // Both releases in one cycle would free a row of the tail twice
  a_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(release_symbol && release_tail));
  a_turn_ring_full :
  assert property (@(posedge clk) disable iff (!rst_n) turn_ready |-> open < TURNS);

  // A turn takes one SINR record per block. A second one is a record of an
  // earlier job under the same job number.
  a_sinr_once :
  assert property (@(posedge clk) disable iff (!rst_n) sinr_take |-> !sinr_seen[sinr_turn][sinr_offset]);

  // Staging is never reserved twice, and a write lands only in a group that
  // its own turn still holds
  a_stage_reserve_once :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> overlap == 0);
  for (genvar b = 0; b < `DL_STAGE_BANKS; b++) begin : g_bank
    a_stage_write_held :
    assert property (@(posedge clk) disable iff (!rst_n) stage_write[b] |->
        held[stage_group[b]] && owner[stage_group[b]] == stage_turn);
  end

endmodule

bind dl_tile_turns dl_turns_checker u_dl_turns_checker (
    .clk(clk),
    .rst_n(rst_n),
    .turn_valid(turn_valid),
    .turn_ready(turn_ready),
    .turn_job(turn_job),
    .turn_ntiles(turn_ntiles),
    .turn_symbols(turn_symbols),
    .tail_index(tail_index),
    .tail_job(tail_job),
    .tail_ntiles(tail_ntiles),
    .tail_symbols(tail_symbols),
    .tail_base_group(tail_base_group),
    .tail_row_groups(tail_row_groups),
    .release_symbol(release_symbol),
    .release_tail(release_tail),
    .stage_write(bank_wr_en_reg),
    .stage_group(bank_wr_group_reg),
    .stage_turn(fill2_turn_reg),
    .sinr_take(sinr_take),
    .sinr_turn(sinr_index),
    .sinr_offset(sinr_block[2:0] - block0_reg[sinr_index][2:0])
);

`default_nettype wire
