// Induction helpers on one dl_dma_cut inside the DMA proofs
`include "dl_defs.vh"

// Every stage of the cutter holds a burst of one 64 KiB region with that
// region's window, and a burst in the window stays inside it and its page.
module dl_dma_cut_helpers (
    input logic clk,
    input logic rst_n,
    input logic [15:0] window_low,
    input logic [15:0] window_high,
    input logic active_reg,
    input logic [`DL_ADDR_W-1:0] addr_reg,
    input logic [`DL_BEATS_W-1:0] remaining_reg,
    input logic [`DL_ADDR_W-1:0] win_base_reg,
    input logic [`DL_ADDR_W-1:0] win_limit_reg,
    input logic cut_valid_reg,
    input logic [`DL_ADDR_W-1:0] cut_addr_reg,
    input logic [4:0] cut_beats_reg,
    input logic [11:0] cut_end_reg,
    input logic [`DL_ADDR_W-1:0] cut_win_base_reg,
    input logic [`DL_ADDR_W-1:0] cut_win_limit_reg,
    input logic out_valid_reg,
    input logic out_in_window_reg,
    input logic [`DL_ADDR_W-1:0] out_addr_reg,
    input logic [3:0] out_len_reg
);

  localparam int ADDR_W = `DL_ADDR_W;

  wire [16:0] act_end = {1'b0, addr_reg[15:0]} + {2'b0, remaining_reg, 6'd0};
  wire [6:0] cut_page_end = {1'b0, cut_addr_reg[11:6]} + {2'b0, cut_beats_reg};
  wire [16:0] out_last = {1'b0, out_addr_reg[15:0]} + {7'b0, out_len_reg, 6'd0} + 17'd63;
  wire [12:0] out_page_end = {1'b0, out_addr_reg[11:0]} + {3'b0, out_len_reg, 6'd0} + 13'd64;

  h_active :
  assert property (@(posedge clk) !rst_n || !active_reg ||
      (addr_reg[5:0] == 6'd0 && !act_end[16] &&
       win_base_reg == {addr_reg[ADDR_W-1:16], window_low} &&
       win_limit_reg == {addr_reg[ADDR_W-1:16], window_high}));
  h_cut :
  assert property (@(posedge clk) !rst_n || !cut_valid_reg ||
      (cut_addr_reg[5:0] == 6'd0 && cut_beats_reg <= 5'd16 && cut_page_end <= 7'd64 &&
       (cut_beats_reg == 0 || cut_end_reg == {cut_addr_reg[11:6] + 6'(cut_beats_reg) - 6'd1, 6'h3F}) &&
       cut_win_base_reg == {cut_addr_reg[ADDR_W-1:16], window_low} &&
       cut_win_limit_reg == {cut_addr_reg[ADDR_W-1:16], window_high}));
  h_out :
  assert property (@(posedge clk) !rst_n || !out_valid_reg ||
      !out_in_window_reg || (out_addr_reg[5:0] == 6'd0 && out_page_end <= 13'h1000 &&
       out_addr_reg[15:0] >= window_low && out_last <= {1'b0, window_high}));

endmodule
