// Pipelined reciprocal unit
//
// For a positive x we return e = bitlen(x) + 15 and m = floor((2^e - 1) / x),
// so 2^15 <= m < 2^16 and 1/x is m * 2^-e. The quotient is found by restoring
// division: the dividend 2^e - 1 is all ones, so after the leading bit every
// step shifts a one into the remainder. Zero or negative input gives (0, 0).
// One input is taken every cycle and a tag travels with it.
`include "dl_defs.vh"

module dl_recip #(
    parameter IN_W = 49,
    parameter TAG_W = 8,
    parameter STEPS_PER_STAGE = 2
) (
    input wire clk,
    input wire rst_n,

    input wire in_valid,
    input wire [IN_W-1:0] in_x,
    input wire [TAG_W-1:0] in_tag,

    output wire out_valid,
    output wire [`DL_RCP_W-1:0] out_m,
    output wire [`DL_RCP_E_W-1:0] out_e,
    output wire [TAG_W-1:0] out_tag
);

  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam STEPS = M_W - 1;
  localparam [E_W-1:0] E_BIAS = M_W - 1;
  localparam STAGES = (STEPS + STEPS_PER_STAGE - 1) / STEPS_PER_STAGE;
  localparam R_W = IN_W + 1;

  // Input register
  reg in_valid_reg;
  reg [IN_W-1:0] x_reg;
  reg [TAG_W-1:0] in_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_valid;
    end
    x_reg <= in_x;
    in_tag_reg <= in_tag;
  end

  // Leading one and first remainder
  reg [E_W-1:0] length;
  reg [R_W-1:0] ones;
  integer k;

  always @(*) begin
    length = {E_W{1'b0}};
    for (k = 0; k < IN_W - 1; k = k + 1) begin
      if (x_reg[k]) begin
        length = k[E_W-1:0] + 1'b1;
      end
    end
  end

  always @(*) begin
    ones = {R_W{1'b0}};
    for (k = 0; k < IN_W - 1; k = k + 1) begin
      ones[k] = (k < length);
    end
  end

  wire positive = !x_reg[IN_W-1] && (x_reg != {IN_W{1'b0}});

  reg stage_valid_reg[0:STAGES];
  reg stage_positive_reg[0:STAGES];
  reg [R_W-1:0] stage_rem_reg[0:STAGES];
  reg [R_W-1:0] stage_div_reg[0:STAGES];
  reg [M_W-1:0] stage_q_reg[0:STAGES];
  reg [E_W-1:0] stage_e_reg[0:STAGES];
  reg [TAG_W-1:0] stage_tag_reg[0:STAGES];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg[0] <= 1'b0;
    end else begin
      stage_valid_reg[0] <= in_valid_reg;
    end
    stage_positive_reg[0] <= positive;
    stage_rem_reg[0] <= ones - {1'b0, x_reg};
    stage_div_reg[0] <= {1'b0, x_reg};
    stage_q_reg[0] <= {1'b1, {(M_W - 1) {1'b0}}};
    stage_e_reg[0] <= length + E_BIAS;
    stage_tag_reg[0] <= in_tag_reg;
  end

  // Division stages
  genvar g;
  generate
    for (g = 0; g < STAGES; g = g + 1) begin : g_stage
      reg [R_W-1:0] rem;
      reg [M_W-1:0] quotient;
      reg [R_W:0] trial;
      integer step;

      always @(*) begin
        rem = stage_rem_reg[g];
        quotient = stage_q_reg[g];
        for (step = 0; step < STEPS_PER_STAGE; step = step + 1) begin
          if (g * STEPS_PER_STAGE + step < STEPS) begin
            trial = {rem, 1'b1} - {1'b0, stage_div_reg[g]};
            if (!trial[R_W]) begin
              rem = trial[R_W-1:0];
              quotient[STEPS-1-(g*STEPS_PER_STAGE+step)] = 1'b1;
            end else begin
              rem = {rem[R_W-2:0], 1'b1};
            end
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          stage_valid_reg[g+1] <= 1'b0;
        end else begin
          stage_valid_reg[g+1] <= stage_valid_reg[g];
        end
        stage_positive_reg[g+1] <= stage_positive_reg[g];
        stage_rem_reg[g+1] <= rem;
        stage_div_reg[g+1] <= stage_div_reg[g];
        stage_q_reg[g+1] <= quotient;
        stage_e_reg[g+1] <= stage_e_reg[g];
        stage_tag_reg[g+1] <= stage_tag_reg[g];
      end
    end
  endgenerate

  assign out_valid = stage_valid_reg[STAGES];
  assign out_m = stage_positive_reg[STAGES] ? stage_q_reg[STAGES] : {M_W{1'b0}};
  assign out_e = stage_positive_reg[STAGES] ? stage_e_reg[STAGES] : {E_W{1'b0}};
  assign out_tag = stage_tag_reg[STAGES];

endmodule
