// Starting residual of dl_mf: z0 = c - G d0 - rnd(G_T x_T, 10) per context
//
// c and G_T x_T wait in context RAMs until G d0 of their RE comes out of the
// constellation multipliers, which read their own copy of the G rows. z0 is
// written into a third context RAM and read when the RE leaves, so the read
// word is the z output register of dl_mf.
`include "dl_defs.vh"

module dl_mf_z0 #(
    parameter N_LAYERS = 16,
    parameter MF_ROWS  = 16,
    parameter CTX      = 8
) (
    input wire clk,
    input wire rst_n,

    // G rows from dl_chan
    input wire mfg_wr_valid,
    input wire [`DL_CHAN_BANK_W-1:0] mfg_wr_bank,
    input wire [$clog2(N_LAYERS)-1:0] mfg_wr_row,
    input wire [N_LAYERS*2*`DL_GZ_W-1:0] mfg_wr_g,

    // c and G_T x_T of a context
    input wire c_wr_en,
    input wire gtx_wr_en,
    input wire [$clog2(CTX)-1:0] wr_ctx,
    input wire [2*N_LAYERS*`DL_C_W-1:0] c_wr_data,
    input wire [2*N_LAYERS*`DL_Z_W-1:0] gtx_wr_data,

    // G d0: the bank of the context it takes next, read two cycles ahead of
    // d0, then d0 with its valid and context
    input wire g_rd_en,
    input wire [`DL_CHAN_BANK_W-1:0] g_rd_bank,
    input wire gd_valid,
    input wire [$clog2(CTX)-1:0] gd_ctx,
    input wire [2*N_LAYERS*`DL_D_W-1:0] gd_d,

    // z0 written and read
    output wire z_done_valid,
    output wire [$clog2(CTX)-1:0] z_done_ctx,
    input wire z_rd_en,
    input wire [$clog2(CTX)-1:0] z_rd_ctx,
    output wire [2*N_LAYERS*`DL_Z_W-1:0] z_rd_data
);

  localparam N = N_LAYERS;
  localparam GZ_W = `DL_GZ_W;
  localparam Z_W = `DL_Z_W;
  localparam C_W = `DL_C_W;
  localparam GD_W = `DL_MF_GD_W;
  localparam CTX_W = $clog2(CTX);
  localparam G_ROW_W = N * 2 * GZ_W;
  localparam C_CTX_W = 2 * N * C_W;
  localparam Z_CTX_W = 2 * N * Z_W;
  localparam NB = `DL_CHAN_BANKS;

  // G rows for G d0
  wire [MF_ROWS*G_ROW_W-1:0] g_rd_data;

  genvar row;
  generate
    for (row = 0; row < MF_ROWS; row = row + 1) begin : g_ram
      dl_ram_1r1w #(
          .WIDTH(G_ROW_W),
          .DEPTH(NB)
      ) u_gd_ram (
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

  // c and G_T x_T, read once when z0 is formed
  wire gd_ahead_valid;
  wire [CTX_W-1:0] gd_ahead_ctx;
  wire [C_CTX_W-1:0] c_rd_data;
  wire [Z_CTX_W-1:0] gtx_rd_data;

  dl_ram_1r1w #(
      .WIDTH(C_CTX_W),
      .DEPTH(CTX)
  ) u_ctx_c (
      .clk(clk),
      .wr_en(c_wr_en),
      .wr_addr(wr_ctx),
      .wr_data(c_wr_data),
      .rd_en(gd_ahead_valid),
      .rd_addr(gd_ahead_ctx),
      .rd_data(c_rd_data)
  );

  dl_ram_1r1w #(
      .WIDTH(Z_CTX_W),
      .DEPTH(CTX)
  ) u_ctx_gtx (
      .clk(clk),
      .wr_en(gtx_wr_en),
      .wr_addr(wr_ctx),
      .wr_data(gtx_wr_data),
      .rd_en(gd_ahead_valid),
      .rd_addr(gd_ahead_ctx),
      .rd_data(gtx_rd_data)
  );

  // G d0 on the constellation multipliers
  wire [2*N*GD_W-1:0] gd_out;

  dl_mf_gd #(
      .N_LAYERS(N_LAYERS),
      .SUM_W(GD_W),
      .TAG_W(CTX_W)
  ) u_gd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gd_valid),
      .in_tag(gd_ctx),
      .in_g_ahead(g_rd_data[N*G_ROW_W-1:0]),
      .in_d(gd_d),
      .ahead_valid(gd_ahead_valid),
      .ahead_tag(gd_ahead_ctx),
      .out_valid(z_done_valid),
      .out_tag(z_done_ctx),
      .out_gd(gd_out)
  );

  // z0, held until the RE leaves
  wire [Z_CTX_W-1:0] z_next;

  genvar coord;
  generate
    for (coord = 0; coord < 2 * N; coord = coord + 1) begin : g_z
      assign z_next[coord*Z_W+:Z_W] = {{(Z_W - C_W) {c_rd_data[coord*C_W+C_W-1]}}, c_rd_data[coord*C_W+:C_W]} -
          gd_out[coord*GD_W+:GD_W] - gtx_rd_data[coord*Z_W+:Z_W];
    end
  endgenerate

  dl_ram_1r1w #(
      .WIDTH(Z_CTX_W),
      .DEPTH(CTX)
  ) u_ctx_z (
      .clk(clk),
      .wr_en(z_done_valid),
      .wr_addr(z_done_ctx),
      .wr_data(z_next),
      .rd_en(z_rd_en),
      .rd_addr(z_rd_ctx),
      .rd_data(z_rd_data)
  );

endmodule
