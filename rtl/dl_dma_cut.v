`include "dl_defs.vh"

// DMA burst cutter
//
// Takes one command at a time and cuts it into bursts of 1 to 16 beats that
// never cross a 4 KiB boundary or run past the end of the command. Each burst
// is checked against the command's window one stage later, and every burst
// leaves with its result so that the caller decides whether to issue or drop
// it. Bursts of one command leave in address order.
module dl_dma_cut #(
    parameter TAG_W = 5
) (
    input wire clk,
    input wire rst_n,

    input wire cmd_valid,
    output wire cmd_ready,
    input wire [`DL_ADDR_W-1:0] cmd_addr,
    input wire [`DL_BEATS_W-1:0] cmd_beats,
    input wire [`DL_ADDR_W-1:0] cmd_win_base,
    input wire [`DL_ADDR_W-1:0] cmd_win_limit,
    input wire [TAG_W-1:0] cmd_tag,

    output wire burst_valid,
    input wire burst_ready,
    output wire [`DL_ADDR_W-1:0] burst_addr,
    output wire [`DL_BURST_LEN_W-1:0] burst_len,
    output wire [`DL_BEATS_W-1:0] burst_offset,
    output wire burst_last,
    output wire burst_in_window,
    output wire [TAG_W-1:0] burst_tag
);

  localparam BEAT_BITS = `DL_BEAT_OFFSET_W;
  localparam PAGE_BITS = 12;
  localparam MAX_BEATS = 16;
  localparam LEN_W = `DL_BURST_LEN_W;
  localparam CUT_W = LEN_W + 1;
  localparam PAGE_BEATS_W = PAGE_BITS - BEAT_BITS + 1;
  localparam [PAGE_BEATS_W-1:0] PAGE_BEATS = 7'd64;

  // Command being cut
  reg active_reg;
  reg [`DL_ADDR_W-1:0] addr_reg;
  reg [`DL_BEATS_W-1:0] remaining_reg;
  reg [`DL_BEATS_W-1:0] offset_reg;
  reg [`DL_ADDR_W-1:0] win_base_reg;
  reg [`DL_ADDR_W-1:0] win_limit_reg;
  reg [TAG_W-1:0] tag_reg;

  // Cut stage
  reg cut_valid_reg;
  reg [`DL_ADDR_W-1:0] cut_addr_reg;
  reg [CUT_W-1:0] cut_beats_reg;
  reg [PAGE_BITS-1:0] cut_end_reg;
  reg [`DL_BEATS_W-1:0] cut_offset_reg;
  reg cut_last_reg;
  reg [`DL_ADDR_W-1:0] cut_win_base_reg;
  reg [`DL_ADDR_W-1:0] cut_win_limit_reg;
  reg [TAG_W-1:0] cut_tag_reg;

  // Checked stage
  reg out_valid_reg;
  reg [`DL_ADDR_W-1:0] out_addr_reg;
  reg [LEN_W-1:0] out_len_reg;
  reg [`DL_BEATS_W-1:0] out_offset_reg;
  reg out_last_reg;
  reg out_in_window_reg;
  reg [TAG_W-1:0] out_tag_reg;

  wire out_free = !out_valid_reg || burst_ready;
  wire cut_free = !cut_valid_reg || out_free;
  wire cut_fire = active_reg && cut_free;

  // Burst length
  wire [PAGE_BEATS_W-1:0] page_beats = PAGE_BEATS - {1'b0, addr_reg[PAGE_BITS-1:BEAT_BITS]};
  wire [PAGE_BEATS_W-1:0] cap_beats = (page_beats > MAX_BEATS) ? MAX_BEATS : page_beats;
  wire [CUT_W-1:0] beats = (remaining_reg < {{(`DL_BEATS_W - PAGE_BEATS_W) {1'b0}}, cap_beats}) ?
      remaining_reg[CUT_W-1:0] : cap_beats[CUT_W-1:0];
  wire [PAGE_BITS-1:0] end_byte = {
    addr_reg[PAGE_BITS-1:BEAT_BITS] + {{(PAGE_BITS - BEAT_BITS - CUT_W) {1'b0}}, beats} - 1'b1,
    {BEAT_BITS{1'b1}}
  };
  wire last_cut = ({{(`DL_BEATS_W - CUT_W) {1'b0}}, beats} == remaining_reg);

  // Window check
  wire [`DL_ADDR_W-1:0] cut_end_addr = {cut_addr_reg[`DL_ADDR_W-1:PAGE_BITS], cut_end_reg};
  // A command of zero beats leaves as one refused burst, so its owner still
  // gets a status.
  wire in_window = (cut_beats_reg != {CUT_W{1'b0}}) && (cut_addr_reg >= cut_win_base_reg) &&
      (cut_end_addr <= cut_win_limit_reg);

  assign cmd_ready = !active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      cut_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      if (cmd_valid && !active_reg) begin
        active_reg <= 1'b1;
      end else if (cut_fire && last_cut) begin
        active_reg <= 1'b0;
      end

      if (cut_free) begin
        cut_valid_reg <= cut_fire;
      end

      if (out_free) begin
        out_valid_reg <= cut_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_valid && !active_reg) begin
      addr_reg <= cmd_addr;
      remaining_reg <= cmd_beats;
      offset_reg <= {`DL_BEATS_W{1'b0}};
      win_base_reg <= cmd_win_base;
      win_limit_reg <= cmd_win_limit;
      tag_reg <= cmd_tag;
    end else if (cut_fire) begin
      addr_reg <= addr_reg + {{(`DL_ADDR_W - CUT_W - BEAT_BITS) {1'b0}}, beats, {BEAT_BITS{1'b0}}};
      remaining_reg <= remaining_reg - {{(`DL_BEATS_W - CUT_W) {1'b0}}, beats};
      offset_reg <= offset_reg + {{(`DL_BEATS_W - CUT_W) {1'b0}}, beats};
    end

    if (cut_fire) begin
      cut_addr_reg <= addr_reg;
      cut_beats_reg <= beats;
      cut_end_reg <= end_byte;
      cut_offset_reg <= offset_reg;
      cut_last_reg <= last_cut;
      cut_win_base_reg <= win_base_reg;
      cut_win_limit_reg <= win_limit_reg;
      cut_tag_reg <= tag_reg;
    end

    if (out_free && cut_valid_reg) begin
      out_addr_reg <= cut_addr_reg;
      out_len_reg <= cut_beats_reg[LEN_W-1:0] - 1'b1;
      out_offset_reg <= cut_offset_reg;
      out_last_reg <= cut_last_reg;
      out_in_window_reg <= in_window;
      out_tag_reg <= cut_tag_reg;
    end
  end

  assign burst_valid = out_valid_reg;
  assign burst_addr = out_addr_reg;
  assign burst_len = out_len_reg;
  assign burst_offset = out_offset_reg;
  assign burst_last = out_last_reg;
  assign burst_in_window = out_in_window_reg;
  assign burst_tag = out_tag_reg;

endmodule
