// One entry of A = W^H D^-1 W for dl_chan
//
// Each term conj(W_kl) W_km is scaled by the pivot reciprocal mantissa m_k and
// rounded on its own by 36 + e_k - f before the terms are summed, exactly as
// the numerics define it. The caller passes the two columns of W already
// masked to the kept pivots k >= max(l, m), and gets conj(A_lm) back.
`include "dl_defs.vh"

module dl_chan_aterm #(
    parameter N_LAYERS = 16,
    parameter L_W = 26,
    parameter A_W = 48,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire [TAG_W-1:0] in_tag,
    input wire [N_LAYERS*L_W-1:0] in_a_re,
    input wire [N_LAYERS*L_W-1:0] in_a_im,
    input wire [N_LAYERS*L_W-1:0] in_b_re,
    input wire [N_LAYERS*L_W-1:0] in_b_im,
    input wire [N_LAYERS*`DL_RCP_W-1:0] in_scale,
    input wire [N_LAYERS*`DL_CHAN_SHIFT_W-1:0] in_shift,

    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [A_W-1:0] out_re,
    output wire [A_W-1:0] out_im
);

  localparam N = N_LAYERS;
  localparam M_W = `DL_RCP_W;
  localparam SHIFT_W = `DL_CHAN_SHIFT_W;
  localparam ROUNDED_W = 56;
  localparam SUM_W = ROUNDED_W + 5;
  localparam LANE_STAGES = 5;
  localparam [A_W-1:0] A_MAX = {1'b0, {(A_W - 1) {1'b1}}};

  integer k;
  genvar gi;

  // Valid and tag beside the lanes
  reg [LANE_STAGES-1:0] valid_reg;
  reg [TAG_W-1:0] tag_reg[0:LANE_STAGES-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LANE_STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LANE_STAGES-2:0], in_valid};
    end
    tag_reg[0] <= in_tag;
    for (k = 1; k < LANE_STAGES; k = k + 1) begin
      tag_reg[k] <= tag_reg[k-1];
    end
  end

  // Terms, one lane per k
  wire [N*ROUNDED_W-1:0] rounded_re;
  wire [N*ROUNDED_W-1:0] rounded_im;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lane
      dl_chan_alane #(
          .L_W(L_W),
          .SHIFT_W(SHIFT_W),
          .ROUNDED_W(ROUNDED_W)
      ) u_lane (
          .clk(clk),
          .in_a_re(in_a_re[gi*L_W+:L_W]),
          .in_a_im(in_a_im[gi*L_W+:L_W]),
          .in_b_re(in_b_re[gi*L_W+:L_W]),
          .in_b_im(in_b_im[gi*L_W+:L_W]),
          .in_scale(in_scale[gi*M_W+:M_W]),
          .in_shift(in_shift[gi*SHIFT_W+:SHIFT_W]),
          .out_re(rounded_re[gi*ROUNDED_W+:ROUNDED_W]),
          .out_im(rounded_im[gi*ROUNDED_W+:ROUNDED_W])
      );
    end
  endgenerate

  // Sum and saturate
  wire sum_valid;
  wire [TAG_W-1:0] sum_tag;
  wire [2*SUM_W-1:0] sum;
  reg [2*N*SUM_W-1:0] terms;

  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      terms[k*SUM_W+:SUM_W] = {
        {(SUM_W - ROUNDED_W) {rounded_re[k*ROUNDED_W+ROUNDED_W-1]}},
        rounded_re[k*ROUNDED_W+:ROUNDED_W]
      };
      terms[(N+k)*SUM_W+:SUM_W] = {
        {(SUM_W - ROUNDED_W) {rounded_im[k*ROUNDED_W+ROUNDED_W-1]}},
        rounded_im[k*ROUNDED_W+:ROUNDED_W]
      };
    end
  end

  dl_chan_tree #(
      .LANES(2),
      .TERMS(N),
      .W(SUM_W),
      .TAG_W(TAG_W)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_reg[LANE_STAGES-1]),
      .in_tag(tag_reg[LANE_STAGES-1]),
      .in_terms(terms),
      .out_valid(sum_valid),
      .out_tag(sum_tag),
      .out_sum(sum)
  );

  function automatic [A_W-1:0] sat_a;
    input [SUM_W-1:0] value;
    begin
      if ($signed(value) > $signed({{(SUM_W - A_W) {1'b0}}, A_MAX})) begin
        sat_a = A_MAX;
      end else if ($signed(value) < -$signed({{(SUM_W - A_W) {1'b0}}, A_MAX})) begin
        sat_a = -A_MAX;
      end else begin
        sat_a = value[A_W-1:0];
      end
    end
  endfunction

  reg out_valid_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg [A_W-1:0] out_re_reg;
  reg [A_W-1:0] out_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= sum_valid;
    end
    out_tag_reg <= sum_tag;
    out_re_reg  <= sat_a(sum[SUM_W-1:0]);
    out_im_reg  <= sat_a(sum[2*SUM_W-1:SUM_W]);
  end

  assign out_valid = out_valid_reg;
  assign out_tag = out_tag_reg;
  assign out_re = out_re_reg;
  assign out_im = out_im_reg;

endmodule
