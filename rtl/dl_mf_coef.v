// Coefficient RAMs of dl_mf, one H, A and G RAM per array row
//
// dl_chan writes each block's H beats, A rows and G rows into the bank it
// fills, and the array reads one word of every row per cycle. The G rows
// that G d0 reads are kept in a copy of their own in dl_mf_z0.
`include "dl_defs.vh"

module dl_mf_coef #(
    parameter N_LAYERS = 16,
    parameter MF_ROWS  = 16
) (
    input wire clk,

    // Writes from dl_chan
    input wire mfh_wr_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfh_wr_bank,
    input wire [$clog2(N_LAYERS)-1:0] mfh_wr_row,
    input wire mfh_wr_beat,
    input wire [`DL_DATA_W-1:0] mfh_wr_data,
    input wire mfa_wr_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfa_wr_bank,
    input wire [$clog2(N_LAYERS)-1:0] mfa_wr_row,
    input wire [N_LAYERS*2*`DL_A_W-1:0] mfa_wr_a,
    input wire mfg_wr_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfg_wr_bank,
    input wire [$clog2(N_LAYERS)-1:0] mfg_wr_row,
    input wire [N_LAYERS*2*`DL_GZ_W-1:0] mfg_wr_g,

    // Reads, one word per array row
    input wire h_rd_en,
    input wire [`DL_CHAN_BANK_W-1:0] h_rd_bank,
    input wire h_rd_beat,
    output wire [MF_ROWS*`DL_DATA_W-1:0] h_rd_data,
    input wire a_rd_en,
    input wire [`DL_CHAN_BANK_W-1:0] a_rd_bank,
    output wire [MF_ROWS*N_LAYERS*2*`DL_A_W-1:0] a_rd_data,
    input wire g_rd_en,
    input wire [`DL_CHAN_BANK_W-1:0] g_rd_bank,
    output wire [MF_ROWS*N_LAYERS*2*`DL_GZ_W-1:0] g_rd_data
);

  localparam N = N_LAYERS;
  localparam H_ROW_W = `DL_DATA_W;
  localparam A_ROW_W = N * 2 * `DL_A_W;
  localparam G_ROW_W = N * 2 * `DL_GZ_W;
  localparam NB = `DL_CHAN_BANKS;
  localparam H_BEATS = 2;

  genvar row;
  generate
    for (row = 0; row < MF_ROWS; row = row + 1) begin : g_ram
      dl_ram_1r1w #(
          .WIDTH(H_ROW_W),
          .DEPTH(H_BEATS * NB)
      ) u_h (
          .clk(clk),
          .wr_en(mfh_wr_valid && (mfh_wr_row == row)),
          .wr_addr({mfh_wr_bank, mfh_wr_beat}),
          .wr_data(mfh_wr_data),
          .rd_en(h_rd_en),
          .rd_addr({h_rd_bank, h_rd_beat}),
          .rd_data(h_rd_data[row*H_ROW_W+:H_ROW_W])
      );

      dl_ram_1r1w #(
          .WIDTH(A_ROW_W),
          .DEPTH(NB)
      ) u_a (
          .clk(clk),
          .wr_en(mfa_wr_valid && (mfa_wr_row == row)),
          .wr_addr(mfa_wr_bank),
          .wr_data(mfa_wr_a),
          .rd_en(a_rd_en),
          .rd_addr(a_rd_bank),
          .rd_data(a_rd_data[row*A_ROW_W+:A_ROW_W])
      );

      dl_ram_1r1w #(
          .WIDTH(G_ROW_W),
          .DEPTH(NB)
      ) u_g (
          .clk(clk),
          .wr_en(mfg_wr_valid && (mfg_wr_row == row)),
          .wr_addr(mfg_wr_bank),
          .wr_data(mfg_wr_g),
          .rd_en(g_rd_en),
          .rd_addr(g_rd_bank),
          .rd_data(g_rd_data[row*G_ROW_W+:G_ROW_W])
      );
    end
  endgenerate

endmodule
