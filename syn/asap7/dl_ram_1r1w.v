// ASAP7 synthesis view of dl_ram_1r1w
//
// Arrays up to DL_RAM_FLOP_BITS (4,096 unless defined) stay as flops. Larger
// ones are tiled onto the fakeregfile macros (32x46, 64x64 or 128x64), whole
// macros across the word and banks down the depth, with the bank chosen by
// the upper read address. The macros' read-during-write result is not
// specified, so a same-address read and write in one cycle is left to the RTL
// model to define.
module dl_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input wire clk,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam BITS = WIDTH * DEPTH;
`ifdef DL_RAM_FLOP_BITS
  localparam FLOP_BITS = `DL_RAM_FLOP_BITS;
`else
  localparam FLOP_BITS = 4096;
`endif
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  generate
    if (BITS <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_q;
    end else begin : g_macros
      wire [31:0] wr_addr_ext = {{(32 - ADDR_W) {1'b0}}, wr_addr};
      wire [31:0] rd_addr_ext = {{(32 - ADDR_W) {1'b0}}, rd_addr};
      wire [MACRO_ADDR_W-1:0] wr_word = wr_addr_ext[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] rd_word = rd_addr_ext[MACRO_ADDR_W-1:0];
      wire [BANK_W-1:0] wr_bank = wr_addr_ext[MACRO_ADDR_W+:BANK_W];
      wire [BANK_W-1:0] rd_bank = rd_addr_ext[MACRO_ADDR_W+:BANK_W];
      wire [COLS*MACRO_WIDTH-1:0] wr_line = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      wire [COLS*MACRO_WIDTH-1:0] rd_lines[0:BANKS-1];

      genvar bank, col;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire wr_sel = wr_en && (wr_bank == bank);
        wire rd_sel = rd_en && (rd_bank == bank);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] wr_slice = wr_line[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] rd_slice;

          // Write mask tied off because the wrapper writes whole words
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk(clk),
                .wen_in(wr_sel),
                .waddr_in(wr_word),
                .wdata_in(wr_slice),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rclk(clk),
                .ren_in(rd_sel),
                .raddr_in(rd_word),
                .rdata_out(rd_slice)
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk(clk),
                .wen_in(wr_sel),
                .waddr_in(wr_word),
                .wdata_in(wr_slice),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rclk(clk),
                .ren_in(rd_sel),
                .raddr_in(rd_word),
                .rdata_out(rd_slice)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk(clk),
                .wen_in(wr_sel),
                .waddr_in(wr_word),
                .wdata_in(wr_slice),
                .wmask_in({MACRO_WIDTH{1'b1}}),
                .rclk(clk),
                .ren_in(rd_sel),
                .raddr_in(rd_word),
                .rdata_out(rd_slice)
            );
          end

          assign rd_lines[bank][col*MACRO_WIDTH+:MACRO_WIDTH] = rd_slice;
        end
      end

      // Output hold
      // A macro output is only trusted in the cycle after its read, so the
      // word is captured there and rd_data keeps it until the next read, as
      // the RTL model does.
      reg rd_fresh;
      reg [BANK_W-1:0] rd_bank_q;
      reg [WIDTH-1:0] rd_hold;
      wire [WIDTH-1:0] rd_macro = rd_lines[rd_bank_q][WIDTH-1:0];

      always @(posedge clk) begin
        rd_fresh <= rd_en;
        if (rd_en) begin
          rd_bank_q <= rd_bank;
        end
        if (rd_fresh) begin
          rd_hold <= rd_macro;
        end
      end

      assign rd_data = rd_fresh ? rd_macro : rd_hold;
    end
  endgenerate

endmodule
