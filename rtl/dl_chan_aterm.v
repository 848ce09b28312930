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
    input wire [N_LAYERS*7-1:0] in_shift,

    output wire out_valid,
    output wire [TAG_W-1:0] out_tag,
    output wire [A_W-1:0] out_re,
    output wire [A_W-1:0] out_im
);

  localparam N = N_LAYERS;
  localparam M_W = `DL_RCP_W;
  localparam PROD_W = 2 * L_W;
  localparam TERM_W = PROD_W + 1;
  localparam SCALED_W = TERM_W + M_W + 1;
  localparam ROUNDED_W = 56;
  localparam SUM_W = ROUNDED_W + 5;
  localparam [A_W-1:0] A_MAX = {1'b0, {(A_W - 1) {1'b1}}};

  integer k;
  genvar gi;

  // Operands
  reg [N*L_W-1:0] a_re_reg;
  reg [N*L_W-1:0] a_im_reg;
  reg [N*L_W-1:0] b_re_reg;
  reg [N*L_W-1:0] b_im_reg;
  reg [N*M_W-1:0] scale_reg[0:2];
  reg [N*7-1:0] shift_reg[0:3];
  reg [TAG_W-1:0] tag_reg[0:4];
  reg [4:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= {valid_reg[3:0], in_valid};
    end
    a_re_reg <= in_a_re;
    a_im_reg <= in_a_im;
    b_re_reg <= in_b_re;
    b_im_reg <= in_b_im;
    scale_reg[0] <= in_scale;
    scale_reg[1] <= scale_reg[0];
    scale_reg[2] <= scale_reg[1];
    shift_reg[0] <= in_shift;
    shift_reg[1] <= shift_reg[0];
    shift_reg[2] <= shift_reg[1];
    shift_reg[3] <= shift_reg[2];
    tag_reg[0] <= in_tag;
    for (k = 1; k < 5; k = k + 1) begin
      tag_reg[k] <= tag_reg[k-1];
    end
  end

  // rnd(v, s) for s >= 14; a rounded term stays below 2^53 in magnitude
  function automatic [ROUNDED_W-1:0] round_term;
    input [SCALED_W-1:0] value;
    input [6:0] shift;
    reg [SCALED_W+1:0] biased;
    reg [SCALED_W+1:0] shifted;
    begin
      if (shift > SCALED_W) begin
        round_term = {ROUNDED_W{1'b0}};
      end else begin
        biased = {{2{value[SCALED_W-1]}}, value} + ({{(SCALED_W + 1) {1'b0}}, 1'b1} << (shift - 1'b1)) -
            {{(SCALED_W + 1) {1'b0}}, value[SCALED_W-1]};
        shifted = $signed(biased) >>> shift;
        round_term = shifted[ROUNDED_W-1:0];
      end
    end
  endfunction

  // Products, then a * conj(b), scale and round per term
  reg [N*PROD_W-1:0] rr_reg;
  reg [N*PROD_W-1:0] ii_reg;
  reg [N*PROD_W-1:0] ri_reg;
  reg [N*PROD_W-1:0] ir_reg;
  reg [N*TERM_W-1:0] term_re_reg;
  reg [N*TERM_W-1:0] term_im_reg;
  reg [N*SCALED_W-1:0] scaled_re_reg;
  reg [N*SCALED_W-1:0] scaled_im_reg;
  reg [N*ROUNDED_W-1:0] rounded_re_reg;
  reg [N*ROUNDED_W-1:0] rounded_im_reg;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lane
      wire signed [L_W-1:0] a_re = a_re_reg[gi*L_W+:L_W];
      wire signed [L_W-1:0] a_im = a_im_reg[gi*L_W+:L_W];
      wire signed [L_W-1:0] b_re = b_re_reg[gi*L_W+:L_W];
      wire signed [L_W-1:0] b_im = b_im_reg[gi*L_W+:L_W];
      wire signed [TERM_W-1:0] rr = {rr_reg[gi*PROD_W+PROD_W-1], rr_reg[gi*PROD_W+:PROD_W]};
      wire signed [TERM_W-1:0] ii = {ii_reg[gi*PROD_W+PROD_W-1], ii_reg[gi*PROD_W+:PROD_W]};
      wire signed [TERM_W-1:0] ri = {ri_reg[gi*PROD_W+PROD_W-1], ri_reg[gi*PROD_W+:PROD_W]};
      wire signed [TERM_W-1:0] ir = {ir_reg[gi*PROD_W+PROD_W-1], ir_reg[gi*PROD_W+:PROD_W]};
      wire signed [TERM_W-1:0] term_re = term_re_reg[gi*TERM_W+:TERM_W];
      wire signed [TERM_W-1:0] term_im = term_im_reg[gi*TERM_W+:TERM_W];
      wire signed [M_W:0] scale = {1'b0, scale_reg[2][gi*M_W+:M_W]};

      always @(posedge clk) begin
        rr_reg[gi*PROD_W+:PROD_W] <= a_re * b_re;
        ii_reg[gi*PROD_W+:PROD_W] <= a_im * b_im;
        ri_reg[gi*PROD_W+:PROD_W] <= a_re * b_im;
        ir_reg[gi*PROD_W+:PROD_W] <= a_im * b_re;
        term_re_reg[gi*TERM_W+:TERM_W] <= rr + ii;
        term_im_reg[gi*TERM_W+:TERM_W] <= ir - ri;
        scaled_re_reg[gi*SCALED_W+:SCALED_W] <= term_re * scale;
        scaled_im_reg[gi*SCALED_W+:SCALED_W] <= term_im * scale;
        rounded_re_reg[gi*ROUNDED_W+:ROUNDED_W] <= round_term(
            scaled_re_reg[gi*SCALED_W+:SCALED_W], shift_reg[3][gi*7+:7]
        );
        rounded_im_reg[gi*ROUNDED_W+:ROUNDED_W] <= round_term(
            scaled_im_reg[gi*SCALED_W+:SCALED_W], shift_reg[3][gi*7+:7]
        );
      end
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
        {(SUM_W - ROUNDED_W) {rounded_re_reg[k*ROUNDED_W+ROUNDED_W-1]}},
        rounded_re_reg[k*ROUNDED_W+:ROUNDED_W]
      };
      terms[(N+k)*SUM_W+:SUM_W] = {
        {(SUM_W - ROUNDED_W) {rounded_im_reg[k*ROUNDED_W+ROUNDED_W-1]}},
        rounded_im_reg[k*ROUNDED_W+:ROUNDED_W]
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
      .in_valid(valid_reg[4]),
      .in_tag(tag_reg[4]),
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
