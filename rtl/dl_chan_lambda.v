// Regularizer of one layer in dl_chan, min(2^38 - 1, rnd(noise * P_l, 16 + s))
`include "dl_defs.vh"

module dl_chan_lambda #(
    parameter LAMBDA_W = 38,
    parameter SHIFT_W = 9
) (
    input wire used,
    input wire [`DL_NOISE_W-1:0] noise,
    input wire [`DL_QM_W-1:0] qm,
    input wire [SHIFT_W-1:0] shift,

    output wire [LAMBDA_W-1:0] lambda
);

  localparam WORD_W = 64;
  localparam WIDE_W = 160;
  localparam POWER_W = 20;
  localparam [WORD_W-1:0] LAMBDA_MAX = {{(WORD_W - LAMBDA_W) {1'b0}}, {LAMBDA_W{1'b1}}};

  function automatic [POWER_W-1:0] column_power;
    input [`DL_QM_W-1:0] qm_code;
    begin
      case (qm_code)
        `DL_QM_QPSK: column_power = 524288;
        `DL_QM_16QAM: column_power = 104858;
        `DL_QM_64QAM: column_power = 24966;
        default: column_power = 6168;
      endcase
    end
  endfunction

  wire [WORD_W-1:0] product = {{(WORD_W - `DL_NOISE_W) {1'b0}}, noise} *
      {{(WORD_W - POWER_W) {1'b0}}, column_power(qm)};
  wire signed [SHIFT_W-1:0] amount = shift;
  reg [WIDE_W-1:0] wide;

  // sat(rnd(v, k), limit) of a non-negative value, left shift for k <= 0
  always @(*) begin
    if (amount <= 0) begin
      wide = {{(WIDE_W - WORD_W) {1'b0}}, product} << (-amount);
    end else begin
      wide = ({{(WIDE_W - WORD_W) {1'b0}}, product} + ({{(WIDE_W - 1) {1'b0}}, 1'b1} << (amount - 1))) >> amount;
    end
  end

  wire [WORD_W-1:0] limited = (wide > {{(WIDE_W - WORD_W) {1'b0}}, LAMBDA_MAX}) ? LAMBDA_MAX : wide[WORD_W-1:0];

  assign lambda = used ? limited[LAMBDA_W-1:0] : {LAMBDA_W{1'b0}};

endmodule
