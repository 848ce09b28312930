// Formal wrapper of dl_dma_cut: every command leaves as its bursts, in order
`include "dl_defs.vh"

module dl_dma_cut_formal #(
    parameter int TAG_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic [`DL_ADDR_W-1:0] cmd_addr,
    input logic [`DL_BEATS_W-1:0] cmd_beats,
    input logic [`DL_ADDR_W-1:0] cmd_win_base,
    input logic [`DL_ADDR_W-1:0] cmd_win_limit,
    input logic [TAG_W-1:0] cmd_tag,
    input logic burst_ready
);

  localparam int ADDR_W = `DL_ADDR_W;
  localparam int BEATS_W = `DL_BEATS_W;
  localparam int SLOTS = 4;

  logic cmd_ready;
  logic burst_valid;
  logic [ADDR_W-1:0] burst_addr;
  logic [3:0] burst_len;
  logic [BEATS_W-1:0] burst_offset;
  logic burst_last;
  logic burst_in_window;
  logic [TAG_W-1:0] burst_tag;

  dl_dma_cut #(
      .TAG_W(TAG_W)
  ) u_cut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_addr(cmd_addr),
      .cmd_beats(cmd_beats),
      .cmd_win_base(cmd_win_base),
      .cmd_win_limit(cmd_win_limit),
      .cmd_tag(cmd_tag),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr(burst_addr),
      .burst_len(burst_len),
      .burst_offset(burst_offset),
      .burst_last(burst_last),
      .burst_in_window(burst_in_window),
      .burst_tag(burst_tag)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  always_comb assume (rst_n == !first_reg);

  // Commands start on a beat and stay below the top of the address space
  wire [ADDR_W:0] cmd_end = {1'b0, cmd_addr} + {{(ADDR_W - BEATS_W - 5) {1'b0}}, cmd_beats, 6'd0};

  always_comb assume (cmd_addr[5:0] == 6'd0 && !cmd_end[ADDR_W]);

  // Commands taken and not yet fully left, oldest at the head
  logic [ADDR_W-1:0] q_addr[SLOTS];
  logic [BEATS_W-1:0] q_beats[SLOTS];
  logic [ADDR_W-1:0] q_base[SLOTS];
  logic [ADDR_W-1:0] q_limit[SLOTS];
  logic [TAG_W-1:0] q_tag[SLOTS];
  logic [1:0] q_head;
  logic [1:0] q_tail;
  logic [2:0] q_count;
  logic [BEATS_W-1:0] done;

  wire take = cmd_valid && cmd_ready;
  wire leave = burst_valid && burst_ready;

  logic [ADDR_W-1:0] head_addr;
  logic [BEATS_W-1:0] head_beats;
  logic [ADDR_W-1:0] head_base;
  logic [ADDR_W-1:0] head_limit;
  logic [TAG_W-1:0] head_tag;

  always_comb begin
    head_addr  = q_addr[q_head];
    head_beats = q_beats[q_head];
    head_base  = q_base[q_head];
    head_limit = q_limit[q_head];
    head_tag   = q_tag[q_head];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_head  <= '0;
      q_tail  <= '0;
      q_count <= '0;
      done    <= '0;
    end else begin
      if (take) begin
        q_addr[q_tail] <= cmd_addr;
        q_beats[q_tail] <= cmd_beats;
        q_base[q_tail] <= cmd_win_base;
        q_limit[q_tail] <= cmd_win_limit;
        q_tag[q_tail] <= cmd_tag;
        q_tail <= q_tail + 2'd1;
      end
      if (leave && burst_last) begin
        q_head <= q_head + 2'd1;
        done   <= '0;
      end else if (leave) begin
        done <= done + BEATS_W'(burst_len) + 1'b1;
      end
      q_count <= q_count + 3'(take) - 3'(leave && burst_last);
    end
  end

  // Expected burst of the head command
  wire [ADDR_W-1:0] want_addr = head_addr + {{(ADDR_W - BEATS_W - 6) {1'b0}}, done, 6'd0};
  wire [BEATS_W-1:0] left = head_beats - done;
  wire [6:0] page_left = 7'd64 - {1'b0, want_addr[11:6]};
  wire [BEATS_W-1:0] cap = (page_left > 7'd16) ? BEATS_W'(16) : BEATS_W'(page_left);
  wire [BEATS_W-1:0] want_beats = (left < cap) ? left : cap;
  wire [BEATS_W-1:0] beats = BEATS_W'(burst_len) + 1'b1;
  wire [ADDR_W-1:0] burst_end = burst_addr + {{(ADDR_W - BEATS_W - 6) {1'b0}}, beats, 6'd0} - 1'b1;
  wire zero = head_beats == 0;

  a_no_overflow :
  assert property (@(posedge clk) !rst_n || !take || q_count < SLOTS);
  a_no_stray :
  assert property (@(posedge clk) !rst_n || !burst_valid || q_count != 0);

  // A command of zero beats leaves as one refused burst
  a_zero :
  assert property (@(posedge clk) !rst_n || !burst_valid || !zero ||
      (burst_last && !burst_in_window && burst_offset == 0 && burst_tag == head_tag));

  // Bursts follow each other through the command, as long as the rules allow
  a_order :
  assert property (@(posedge clk) !rst_n || !burst_valid || zero ||
      (burst_addr == want_addr && burst_offset == done && burst_tag == head_tag));
  a_length :
  assert property (@(posedge clk) !rst_n || !burst_valid || zero ||
      (beats == want_beats && burst_last == (beats == left)));

  // No burst crosses 4 KiB
  a_page :
  assert property (@(posedge clk) !rst_n || !burst_valid || zero ||
      burst_addr[11:0] + {beats, 6'd0} <= 15'h1000);

  // The window verdict is exact
  a_window :
  assert property (@(posedge clk) !rst_n || !burst_valid || zero ||
      burst_in_window == (burst_addr >= head_base && burst_end <= head_limit));

  // An offered burst is held until taken
  logic held_valid;
  logic [ADDR_W+BEATS_W+TAG_W+5:0] held_payload;

  always_ff @(posedge clk) begin
    held_valid <= rst_n && burst_valid && !burst_ready;
    held_payload <= {burst_addr, burst_len, burst_offset, burst_last, burst_in_window, burst_tag};
  end

  a_held :
  assert property (@(posedge clk) !rst_n || !held_valid || (burst_valid &&
      held_payload == {burst_addr, burst_len, burst_offset, burst_last, burst_in_window, burst_tag}));

  // Progress: with burst_ready high, a taken command leaves a burst within
  // three cycles
  logic [2:0] ready_hist;
  logic [2:0] leave_hist;
  logic [2:0] pending_hist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_hist <= '0;
      leave_hist <= '0;
      pending_hist <= '0;
    end else begin
      ready_hist <= {ready_hist[1:0], burst_ready};
      leave_hist <= {leave_hist[1:0], leave};
      pending_hist <= {pending_hist[1:0], q_count != 0};
    end
  end

  a_progress :
  assert property (@(posedge clk) !rst_n || !(ready_hist == 3'b111 && pending_hist[2]) ||
      leave_hist != 3'b000);


  // Helper invariants for the induction: each stage of the cutter holds the
  // next piece of the command queue after the stage ahead of it
  logic [1:0] cut_index;
  logic [BEATS_W-1:0] cut_offset;
  logic [1:0] active_index;
  logic [BEATS_W-1:0] active_offset;
  logic cut_ok;
  logic active_ok;

  always_comb begin
    logic [ADDR_W-1:0] addr;
    logic [BEATS_W-1:0] total;
    logic [BEATS_W-1:0] rest;
    logic [6:0] room;
    logic [BEATS_W-1:0] most;
    logic [BEATS_W-1:0] expect_beats;
    logic [11:0] end_byte;

    cut_index = q_head;
    cut_offset = done;
    if (u_cut.out_valid_reg) begin
      if (u_cut.out_last_reg) begin
        cut_index  = q_head + 2'd1;
        cut_offset = '0;
      end else begin
        cut_offset = done + beats;
      end
    end

    addr = q_addr[cut_index] + {{(ADDR_W - BEATS_W - 6) {1'b0}}, cut_offset, 6'd0};
    total = q_beats[cut_index];
    rest = total - cut_offset;
    room = 7'd64 - {1'b0, addr[11:6]};
    most = (room > 7'd16) ? BEATS_W'(16) : BEATS_W'(room);
    expect_beats = (rest < most) ? rest : most;
    end_byte = addr[11:0] + {expect_beats[5:0], 6'd0} - 12'd1;
    cut_ok = u_cut.cut_addr_reg == addr && u_cut.cut_offset_reg == cut_offset &&
        BEATS_W'(u_cut.cut_beats_reg) == expect_beats && u_cut.cut_last_reg == (expect_beats == rest) &&
        (total == 0 || u_cut.cut_end_reg == end_byte) && cut_offset <= total &&
        u_cut.cut_win_base_reg == q_base[cut_index] && u_cut.cut_win_limit_reg == q_limit[cut_index] &&
        u_cut.cut_tag_reg == q_tag[cut_index];

    active_index = cut_index;
    active_offset = cut_offset;
    if (u_cut.cut_valid_reg) begin
      if (u_cut.cut_last_reg) begin
        active_index  = cut_index + 2'd1;
        active_offset = '0;
      end else begin
        active_offset = cut_offset + BEATS_W'(u_cut.cut_beats_reg);
      end
    end

    addr = q_addr[active_index] + {{(ADDR_W - BEATS_W - 6) {1'b0}}, active_offset, 6'd0};
    total = q_beats[active_index];
    active_ok = u_cut.addr_reg == addr && u_cut.offset_reg == active_offset &&
        u_cut.remaining_reg == total - active_offset && active_offset <= total &&
        (active_offset == 0 || active_offset != total) &&
        u_cut.win_base_reg == q_base[active_index] && u_cut.win_limit_reg == q_limit[active_index] &&
        u_cut.tag_reg == q_tag[active_index];
  end

  wire [1:0] queued_ahead = active_index - q_head;

  h_count :
  assert property (@(posedge clk) !rst_n || (q_count <= 3'd3 && q_tail == q_head + q_count[1:0] &&
      {1'b0, queued_ahead} + 3'(u_cut.active_reg) == q_count));
  h_unfinished :
  assert property (@(posedge clk) !rst_n ||
      ((!u_cut.cut_valid_reg || u_cut.cut_last_reg || u_cut.active_reg) &&
       (!u_cut.out_valid_reg || u_cut.out_last_reg || u_cut.cut_valid_reg || u_cut.active_reg)));
  h_out :
  assert property (@(posedge clk) !rst_n || !u_cut.out_valid_reg || zero || done + beats <= head_beats);
  h_done :
  assert property (@(posedge clk) !rst_n || (done <= head_beats && (q_count != 0 || done == 0)));
  h_cut :
  assert property (@(posedge clk) !rst_n || !u_cut.cut_valid_reg || cut_ok);
  h_active :
  assert property (@(posedge clk) !rst_n || !u_cut.active_reg || active_ok);

  // Address arithmetic of every queued command stays below the top
  logic q_ok;

  always_comb begin
    q_ok = 1'b1;
    for (int k = 0; k < SLOTS; k++) begin
      logic [1:0] slot;
      logic [ADDR_W:0] last_byte;
      slot = q_head + 2'(k);
      last_byte = {1'b0, q_addr[slot]} + {{(ADDR_W - BEATS_W - 5) {1'b0}}, q_beats[slot], 6'd0};
      if (k < int'(q_count) && (q_addr[slot][5:0] != 6'd0 || last_byte[ADDR_W])) q_ok = 1'b0;
    end
  end

  h_queue :
  assert property (@(posedge clk) !rst_n || q_ok);

endmodule
