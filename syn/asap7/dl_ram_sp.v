// ASAP7 synthesis view of dl_ram_sp
//
// Arrays up to 4,096 bits stay as flops. Larger ones are tiled onto one-port
// fakeram macros, whole macros across the word and banks down the depth. The
// macros drive rd_out on write cycles too, so the last read word is held in
// flops to keep rd_data unchanged by a write.
module dl_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input wire clk,
    input wire en,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wr_data,
    output wire [WIDTH-1:0] rd_data
);

  // Macro shapes
  localparam SHAPE_64X256 = 0;
  localparam SHAPE_256X32 = 1;
  localparam SHAPE_256X64 = 2;
  localparam SHAPE_256X128 = 3;
  localparam SHAPE_256X256 = 4;
  localparam SHAPE_2048X39 = 5;

  localparam ADDR_W = $clog2(DEPTH);
  localparam BITS = WIDTH * DEPTH;
  localparam SHAPE = (DEPTH <= 64) ? SHAPE_64X256 :
                     (DEPTH > 256 && WIDTH <= 39) ? SHAPE_2048X39 :
                     (WIDTH <= 32) ? SHAPE_256X32 :
                     (WIDTH <= 64) ? SHAPE_256X64 :
                     (WIDTH <= 128) ? SHAPE_256X128 : SHAPE_256X256;
  localparam MACRO_DEPTH = (SHAPE == SHAPE_64X256) ? 64 : (SHAPE == SHAPE_2048X39) ? 2048 : 256;
  localparam MACRO_WIDTH = (SHAPE == SHAPE_256X32) ? 32 :
                           (SHAPE == SHAPE_256X64) ? 64 :
                           (SHAPE == SHAPE_256X128) ? 128 :
                           (SHAPE == SHAPE_2048X39) ? 39 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  generate
    if (BITS <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_q;

      always @(posedge clk) begin
        if (en) begin
          if (wr_en) begin
            mem[addr] <= wr_data;
          end else begin
            rd_q <= mem[addr];
          end
        end
      end

      assign rd_data = rd_q;
    end else begin : g_macros
      wire [31:0] addr_ext = {{(32 - ADDR_W) {1'b0}}, addr};
      wire [MACRO_ADDR_W-1:0] word = addr_ext[MACRO_ADDR_W-1:0];
      wire [BANK_W-1:0] bank_sel = addr_ext[MACRO_ADDR_W+:BANK_W];
      wire [COLS*MACRO_WIDTH-1:0] wr_line = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      wire [COLS*MACRO_WIDTH-1:0] rd_lines[0:BANKS-1];

      genvar bank, col;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire ce = en && (bank_sel == bank);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] wr_slice = wr_line[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] rd_slice;

          if (SHAPE == SHAPE_64X256) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(ce),
                .we_in(wr_en),
                .addr_in(word),
                .wd_in(wr_slice),
                .rd_out(rd_slice)
            );
          end else if (SHAPE == SHAPE_256X32) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(ce),
                .we_in(wr_en),
                .addr_in(word),
                .wd_in(wr_slice),
                .rd_out(rd_slice)
            );
          end else if (SHAPE == SHAPE_256X64) begin : g_256x64
            fakeram_256x64 u_macro (
                .clk(clk),
                .ce_in(ce),
                .we_in(wr_en),
                .addr_in(word),
                .wd_in(wr_slice),
                .rd_out(rd_slice)
            );
          end else if (SHAPE == SHAPE_256X128) begin : g_256x128
            fakeram_256x128 u_macro (
                .clk(clk),
                .ce_in(ce),
                .we_in(wr_en),
                .addr_in(word),
                .wd_in(wr_slice),
                .rd_out(rd_slice)
            );
          end else if (SHAPE == SHAPE_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(ce),
                .we_in(wr_en),
                .addr_in(word),
                .wd_in(wr_slice),
                .rd_out(rd_slice)
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(ce),
                .we_in(wr_en),
                .addr_in(word),
                .wd_in(wr_slice),
                .rd_out(rd_slice)
            );
          end

          assign rd_lines[bank][col*MACRO_WIDTH+:MACRO_WIDTH] = rd_slice;
        end
      end

      // Output hold
      reg rd_fresh;
      reg [BANK_W-1:0] rd_bank_q;
      reg [WIDTH-1:0] rd_hold;
      wire [WIDTH-1:0] rd_macro = rd_lines[rd_bank_q][WIDTH-1:0];

      always @(posedge clk) begin
        rd_fresh <= en && !wr_en;
        if (en && !wr_en) begin
          rd_bank_q <= bank_sel;
        end
        if (rd_fresh) begin
          rd_hold <= rd_macro;
        end
      end

      assign rd_data = rd_fresh ? rd_macro : rd_hold;
    end
  endgenerate

endmodule
