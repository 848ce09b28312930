// One entry of the shifted G row in dl_chan, rnd(Gram, 32 - t_l - t_m + s)
`include "dl_defs.vh"

module dl_chan_gentry #(
    parameter RAW_W = 40,
    parameter SHIFT_W = 9
) (
    input wire used,
    input wire upper,
    input wire [RAW_W-1:0] raw_re,
    input wire [RAW_W-1:0] raw_im,
    input wire [SHIFT_W-1:0] shift,

    output wire [`DL_GZ_W-1:0] g_re,
    output wire [`DL_GZ_W-1:0] g_im
);

  localparam GZ_W = `DL_GZ_W;
  localparam WORD_W = 64;
  localparam signed [SHIFT_W-1:0] SHIFT_LIMIT = 62;

  // rnd(v, k) of a 64-bit value, and v << -k for k <= 0
  function automatic [WORD_W-1:0] round_shift;
    input [WORD_W-1:0] value;
    input signed [SHIFT_W-1:0] amount;
    reg [WORD_W:0] biased;
    // The top bit of the shifted word is a sign copy
    reg [WORD_W:0] shifted;
    begin
      if (amount <= 0) begin
        round_shift = value << (-amount);
      end else if (amount > SHIFT_LIMIT) begin
        round_shift = {WORD_W{1'b0}};
      end else begin
        biased = {value[WORD_W-1], value} + ({{WORD_W{1'b0}}, 1'b1} << (amount - 1)) -
            {{WORD_W{1'b0}}, value[WORD_W-1]};
        shifted = $signed(biased) >>> amount;
        round_shift = shifted[WORD_W-1:0];
      end
    end
  endfunction

  // G fits 24 bits once the block shift is applied
  wire [WORD_W-1:0] rounded_re = round_shift({{(WORD_W - RAW_W) {raw_re[RAW_W-1]}}, raw_re}, shift);
  wire [WORD_W-1:0] rounded_im = round_shift({{(WORD_W - RAW_W) {raw_im[RAW_W-1]}}, raw_im}, shift);

  assign g_re = used ? rounded_re[GZ_W-1:0] : {GZ_W{1'b0}};
  assign g_im = !used ? {GZ_W{1'b0}} : upper ? rounded_im[GZ_W-1:0] : -rounded_im[GZ_W-1:0];

endmodule
