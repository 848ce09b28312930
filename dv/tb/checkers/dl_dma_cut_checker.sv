// Bound checker of dl_dma_cut: every command leaves as its bursts, in order
`include "dl_defs.vh"

module dl_dma_cut_checker #(
    parameter int TAG_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [`DL_ADDR_W-1:0] cmd_addr,
    input logic [`DL_BEATS_W-1:0] cmd_beats,
    input logic [`DL_ADDR_W-1:0] cmd_win_base,
    input logic [`DL_ADDR_W-1:0] cmd_win_limit,
    input logic [TAG_W-1:0] cmd_tag,
    input logic burst_valid,
    input logic burst_ready,
    input logic [`DL_ADDR_W-1:0] burst_addr,
    input logic [`DL_BURST_LEN_W-1:0] burst_len,
    input logic [`DL_BEATS_W-1:0] burst_offset,
    input logic burst_last,
    input logic burst_in_window,
    input logic [TAG_W-1:0] burst_tag
);

  typedef struct {
    longint addr;
    int beats;
    longint base;
    longint limit;
    logic [TAG_W-1:0] tag;
  } command_t;

  // Commands taken and not yet fully left, and the beats of the oldest that
  // have left
  command_t queue[$];
  int done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
      done <= 0;
    end else begin
      if (burst_valid && burst_ready) begin
        if (burst_last) begin
          void'(queue.pop_front());
          done <= 0;
        end else begin
          done <= done + int'(burst_len) + 1;
        end
      end
      if (cmd_valid && cmd_ready) begin
        queue.push_back('{longint'(cmd_addr), int'(cmd_beats), longint'(cmd_win_base),
                          longint'(cmd_win_limit), cmd_tag});
      end
    end
  end

  // Expected burst of the oldest command
  logic found;
  logic burst_ok;

  always_comb begin
    longint addr;
    longint last_byte;
    int left;
    int room;
    int beats;
    found = queue.size() != 0;
    burst_ok = 1'b0;
    if (found) begin
      if (queue[0].beats == 0) begin
        burst_ok = burst_last && !burst_in_window && burst_offset == 0 && burst_tag == queue[0].tag;
      end else begin
        addr = queue[0].addr + 64 * longint'(done);
        left = queue[0].beats - done;
        room = 64 - int'(addr[11:6]);
        beats = (left < 16) ? left : 16;
        if (room < beats) beats = room;
        last_byte = addr + 64 * longint'(beats) - 1;
        burst_ok = longint'(burst_addr) == addr && int'(burst_offset) == done &&
            int'(burst_len) + 1 == beats && burst_last == (beats == left) && burst_tag == queue[0].tag &&
            burst_in_window == (addr >= queue[0].base && last_byte <= queue[0].limit);
      end
    end
  end

  // Bursts follow each other through the command, as long as 16 beats, the
  // 4 KiB page and the command allow, with an exact window verdict
  a_cut_burst :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> found && burst_ok);

  a_cut_held :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid && !burst_ready |=>
      burst_valid && $stable(
      {burst_addr, burst_len, burst_offset, burst_last, burst_in_window, burst_tag}
  ));

  a_cut_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      found && burst_ready ##1 burst_ready ##1 burst_ready |->
      $past(burst_valid, 2) || $past(burst_valid) || burst_valid);

endmodule

bind dl_dma_cut dl_dma_cut_checker #(
    .TAG_W(TAG_W)
) u_dl_dma_cut_checker (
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
