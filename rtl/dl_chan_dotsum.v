// Rounding, saturation and pivot test of the U and W dot products of dl_chan_ldl
`include "dl_defs.vh"

module dl_chan_dotsum #(
    parameter N_LAYERS = 16,
    parameter SUM_W = 64
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire in_is_u,
    input wire [$clog2(N_LAYERS)-1:0] in_row,
    input wire [$clog2(N_LAYERS)-1:0] in_col,
    input wire [2*`DL_GZ_W-1:0] in_m,
    input wire [SUM_W-1:0] in_re,
    input wire [SUM_W-1:0] in_im,
    input wire [N_LAYERS*`DL_GZ_W-1:0] m_diag,
    input wire [N_LAYERS*`DL_CHAN_LAMBDA_W-1:0] lambda,

    output wire res_valid,
    output wire res_is_u,
    output wire [$clog2(N_LAYERS)-1:0] res_row,
    output wire [$clog2(N_LAYERS)-1:0] res_col,
    output wire [`DL_CHAN_U_W-1:0] res_re,
    output wire [`DL_CHAN_U_W-1:0] res_im,
    output wire res_drop
);

  localparam IDX_W = $clog2(N_LAYERS);
  localparam GZ_W = `DL_GZ_W;
  localparam U_W = `DL_CHAN_U_W;
  localparam L_W = `DL_CHAN_L_W;
  localparam L_FRAC = `DL_CHAN_L_FRAC;
  localparam LAMBDA_W = `DL_CHAN_LAMBDA_W;
  localparam LAMBDA_FRAC = `DL_CHAN_LAMBDA_FRAC;
  localparam PIVOT_DROP = `DL_CHAN_PIVOT_DROP;
  // M_jj is below 2^31, so the pivot test looks at 32 bits of it
  localparam M_DIAG_W = 32;
  localparam [U_W-1:0] U_MAX = {1'b0, {(U_W - 1) {1'b1}}};
  localparam [L_W-1:0] L_MAX = {1'b0, {(L_W - 1) {1'b1}}};

  function automatic [SUM_W-1:0] round_l;
    input [SUM_W-1:0] value;
    reg [SUM_W-1:0] biased;
    begin
      biased  = value + ({{(SUM_W - 1) {1'b0}}, 1'b1} << (L_FRAC - 1)) - {{(SUM_W - 1) {1'b0}}, value[SUM_W-1]};
      round_l = {{L_FRAC{biased[SUM_W-1]}}, biased[SUM_W-1:L_FRAC]};
    end
  endfunction

  function automatic [U_W-1:0] sat_u;
    input [SUM_W-1:0] value;
    begin
      if ($signed(value) > $signed({{(SUM_W - U_W) {1'b0}}, U_MAX})) begin
        sat_u = U_MAX;
      end else if ($signed(value) < -$signed({{(SUM_W - U_W) {1'b0}}, U_MAX})) begin
        sat_u = -U_MAX;
      end else begin
        sat_u = value[U_W-1:0];
      end
    end
  endfunction

  function automatic [L_W-1:0] sat_l;
    input [SUM_W-1:0] value;
    begin
      if ($signed(value) > $signed({{(SUM_W - L_W) {1'b0}}, L_MAX})) begin
        sat_l = L_MAX;
      end else if ($signed(value) < -$signed({{(SUM_W - L_W) {1'b0}}, L_MAX})) begin
        sat_l = -L_MAX;
      end else begin
        sat_l = value[L_W-1:0];
      end
    end
  endfunction

  // M entry, the diagonal with its regularizer
  wire sum_diagonal = in_row == in_col;
  wire [GZ_W-1:0] m_re = sum_diagonal ? m_diag[in_col*GZ_W+:GZ_W] : in_m[GZ_W-1:0];
  wire [GZ_W-1:0] m_im = sum_diagonal ? {GZ_W{1'b0}} : in_m[2*GZ_W-1:GZ_W];
  wire [LAMBDA_W-1:0] lambda_entry = lambda[in_col*LAMBDA_W+:LAMBDA_W];
  wire [SUM_W-1:0] lambda_rounded = ({{(SUM_W - LAMBDA_W) {1'b0}}, lambda_entry} +
                                     {{(SUM_W - LAMBDA_FRAC) {1'b0}}, 1'b1, {(LAMBDA_FRAC - 1) {1'b0}}}) >>
      LAMBDA_FRAC;
  wire [SUM_W-1:0] m_full_re = {{(SUM_W - GZ_W) {m_re[GZ_W-1]}}, m_re} +
      (sum_diagonal ? lambda_rounded : {SUM_W{1'b0}});

  wire [SUM_W-1:0] m_full_im = {{(SUM_W - GZ_W) {m_im[GZ_W-1]}}, m_im};

  reg res_valid_reg;
  reg res_is_u_reg;
  reg [IDX_W-1:0] res_row_reg;
  reg [IDX_W-1:0] res_col_reg;
  reg [U_W-1:0] res_re_reg;
  reg [U_W-1:0] res_im_reg;
  reg res_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= 1'b0;
    end else begin
      res_valid_reg <= in_valid;
    end
    res_is_u_reg <= in_is_u;
    res_row_reg  <= in_row;
    res_col_reg  <= in_col;
    if (in_is_u) begin
      res_re_reg <= sat_u(m_full_re - round_l(in_re));
      res_im_reg <= sat_u(m_full_im - round_l(in_im));
    end else begin
      res_re_reg <= {{(U_W - L_W) {1'b0}}, sat_l(-round_l(in_re))};
      res_im_reg <= {{(U_W - L_W) {1'b0}}, sat_l(-round_l(in_im))};
    end
    // Pivot dropped when D_j <= M_jj >> 12
    res_drop_reg <= $signed(
        sat_u(m_full_re - round_l(in_re))
    ) <= $signed(
        {{(U_W - M_DIAG_W + PIVOT_DROP) {1'b0}}, m_full_re[M_DIAG_W-1:PIVOT_DROP]}
    );
  end

  assign res_valid = res_valid_reg;
  assign res_drop = res_drop_reg;
  assign res_is_u = res_is_u_reg;
  assign res_row = res_row_reg;
  assign res_col = res_col_reg;
  assign res_re = res_re_reg;
  assign res_im = res_im_reg;

endmodule
