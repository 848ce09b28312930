// Complex MAC array of dl_chan, shared by the Gram, the factorization and A
//
// Two lane groups of N_LAYERS dl_chan_cmac, each split into a low and a high
// half with its own partial sums, so a group finishes either one dot product
// over all its lanes or two short ones, one per half. An operation names the
// halves its terms occupy, and every operand sits at the lane of its index,
// so no operand is moved between lanes. The issue stage gives the four halves
// out in a fixed priority: the factorization first, always in group 0, then
// up to two Gram passes, each of which takes one free low and one free high
// half, then up to two A entries. A requester learns its grant in the cycle
// of its request and presents its operands one cycle later. Every result
// comes back in the slot of its low half, or of its high half for a high
// operation, with the requester's tag and source. The results leave
// unregistered, and each user registers them at its own edge.
`include "dl_defs.vh"

module dl_chan_array #(
    parameter N_LAYERS = 16,
    parameter CHAN_MACS = 32,
    parameter HS_W = 16,
    parameter TAG_W = 57
) (
    input wire clk,
    input wire rst_n,

    // Requests and grants, issue cycle
    input wire ldl_req,
    input wire [`DL_CHAN_SPAN_W-1:0] ldl_span,
    input wire a_req,
    input wire a_two,
    input wire [2*`DL_CHAN_SPAN_W-1:0] a_span,
    input wire gram_req,
    input wire gram_two,
    output wire a_grant,
    output wire a_grant_two,
    output wire gram_grant,
    output wire gram_grant_two,

    // Factorization operands, one cycle after the request
    input wire ldl_conj,
    input wire [N_LAYERS*`DL_CHAN_L_W-1:0] ldl_a_re,
    input wire [N_LAYERS*`DL_CHAN_L_W-1:0] ldl_a_im,
    input wire [N_LAYERS*`DL_CHAN_U_W-1:0] ldl_b_re,
    input wire [N_LAYERS*`DL_CHAN_U_W-1:0] ldl_b_im,
    input wire [TAG_W-1:0] ldl_tag,

    // A operands, first and second entry, conj(a) * b rounded per lane
    input wire [2*N_LAYERS*`DL_CHAN_L_W-1:0] a_a_re,
    input wire [2*N_LAYERS*`DL_CHAN_L_W-1:0] a_a_im,
    input wire [2*N_LAYERS*`DL_CHAN_U_W-1:0] a_b_re,
    input wire [2*N_LAYERS*`DL_CHAN_U_W-1:0] a_b_im,
    input wire [2*TAG_W-1:0] a_tag,
    input wire [N_LAYERS*`DL_CHAN_SHIFT_W-1:0] a_shift,

    // Gram operands, first and second pass, conj(a) * b
    input wire [2*N_LAYERS*HS_W-1:0] gram_a_re,
    input wire [2*N_LAYERS*HS_W-1:0] gram_a_im,
    input wire [2*N_LAYERS*HS_W-1:0] gram_b_re,
    input wire [2*N_LAYERS*HS_W-1:0] gram_b_im,
    input wire [2*TAG_W-1:0] gram_tag,

    // Results, one slot per half: low and high of group 0, then of group 1
    output wire [`DL_CHAN_SLOTS-1:0] res_valid,
    output wire [`DL_CHAN_SLOTS*`DL_CHAN_SOURCE_W-1:0] res_source,
    output wire [`DL_CHAN_SLOTS*TAG_W-1:0] res_tag,
    output wire [`DL_CHAN_SLOTS*(`DL_CHAN_LANE_W+$clog2(N_LAYERS))-1:0] res_re,
    output wire [`DL_CHAN_SLOTS*(`DL_CHAN_LANE_W+$clog2(N_LAYERS))-1:0] res_im
);

  localparam N = N_LAYERS;
  localparam HALF = N_LAYERS / 2;
  localparam QUARTER = N_LAYERS / 4;
  localparam SLOTS = `DL_CHAN_SLOTS;
  localparam A_W = `DL_CHAN_L_W;
  localparam B_W = `DL_CHAN_U_W;
  localparam SHIFT_W = `DL_CHAN_SHIFT_W;
  localparam LANE_W = `DL_CHAN_LANE_W;
  localparam SUM_W = LANE_W + $clog2(N_LAYERS);
  localparam SOURCE_W = `DL_CHAN_SOURCE_W;
  localparam SPAN_W = `DL_CHAN_SPAN_W;
  localparam LABEL_W = SOURCE_W + TAG_W;
  localparam LANE_STAGES = 4;
  localparam SELECT_W = 3;
  localparam [SELECT_W-1:0] SEL_NONE = 3'd0, SEL_LDL = 3'd1, SEL_A_FIRST = 3'd2, SEL_A_SECOND = 3'd3,
      SEL_GRAM_FIRST = 3'd4, SEL_GRAM_SECOND = 3'd5;

  // The issue stage is built for two groups of N_LAYERS lanes
  generate
    if (CHAN_MACS != 2 * N_LAYERS) begin : g_size_check
      dl_chan_array_needs_two_groups_of_n_layers u_size_check ();
    end
  endgenerate

  // Issue, slot 2g is the low half of group g and slot 2g + 1 its high half
  reg [SELECT_W-1:0] select[0:SLOTS-1];
  reg [SLOTS-1:0] taken;
  reg a_first_placed;
  reg a_second_placed;
  reg gram_first_placed;
  reg gram_second_placed;
  integer s;

  // Place one operation of the given span in the first halves that fit
  task automatic place;
    input [SPAN_W-1:0] span;
    input [SELECT_W-1:0] source;
    output placed;
    integer group;
    begin
      placed = 1'b0;
      for (group = 0; group < 2; group = group + 1) begin
        if (!placed) begin
          if ((span == `DL_CHAN_SPAN_FULL) && !taken[2*group] && !taken[2*group+1]) begin
            taken[2*group] = 1'b1;
            taken[2*group+1] = 1'b1;
            select[2*group] = source;
            select[2*group+1] = source;
            placed = 1'b1;
          end else if ((span == `DL_CHAN_SPAN_HIGH) && !taken[2*group+1]) begin
            taken[2*group+1] = 1'b1;
            select[2*group+1] = source;
            placed = 1'b1;
          end else if ((span == `DL_CHAN_SPAN_LOW) && !taken[2*group]) begin
            taken[2*group] = 1'b1;
            select[2*group] = source;
            placed = 1'b1;
          end
        end
      end
    end
  endtask

  // A Gram pass takes a free low and a free high half, in either group
  task automatic place_pass;
    input [SELECT_W-1:0] source;
    output placed;
    reg low_free;
    reg high_free;
    begin
      low_free  = !taken[0] || !taken[2];
      high_free = !taken[1] || !taken[3];
      placed = low_free && high_free;
      if (placed) begin
        if (!taken[0]) begin
          taken[0]  = 1'b1;
          select[0] = source;
        end else begin
          taken[2]  = 1'b1;
          select[2] = source;
        end
        if (!taken[1]) begin
          taken[1]  = 1'b1;
          select[1] = source;
        end else begin
          taken[3]  = 1'b1;
          select[3] = source;
        end
      end
    end
  endtask

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      select[s] = SEL_NONE;
    end
    taken = {SLOTS{1'b0}};
    a_first_placed = 1'b0;
    a_second_placed = 1'b0;
    gram_first_placed = 1'b0;
    gram_second_placed = 1'b0;
    // The factorization's low and high halves are those of group 0
    if (ldl_req) begin
      if (ldl_span != `DL_CHAN_SPAN_HIGH) begin
        taken[0]  = 1'b1;
        select[0] = SEL_LDL;
      end
      if (ldl_span != `DL_CHAN_SPAN_LOW) begin
        taken[1]  = 1'b1;
        select[1] = SEL_LDL;
      end
    end
    if (gram_req) begin
      place_pass(SEL_GRAM_FIRST, gram_first_placed);
    end
    if (gram_req && gram_two && gram_first_placed) begin
      place_pass(SEL_GRAM_SECOND, gram_second_placed);
    end
    if (a_req) begin
      place(a_span[SPAN_W-1:0], SEL_A_FIRST, a_first_placed);
    end
    if (a_req && a_two && a_first_placed) begin
      place(a_span[2*SPAN_W-1:SPAN_W], SEL_A_SECOND, a_second_placed);
    end
  end

  assign a_grant = a_first_placed;
  assign a_grant_two = a_second_placed;
  assign gram_grant = gram_first_placed;
  assign gram_grant_two = gram_second_placed;

  reg [SELECT_W-1:0] select_reg[0:SLOTS-1];

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (!rst_n) begin
        select_reg[s] <= SEL_NONE;
      end else begin
        select_reg[s] <= select[s];
      end
    end
  end

  // Groups
  genvar g;
  genvar h;
  genvar k;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_group
      wire [LABEL_W-1:0] label[0:1];
      wire [1:0] busy;
      wire [N*LANE_W-1:0] lane_re;
      wire [N*LANE_W-1:0] lane_im;

      for (h = 0; h < 2; h = h + 1) begin : g_half
        wire [SELECT_W-1:0] sel = select_reg[2*g+h];
        wire from_ldl = sel == SEL_LDL;
        wire from_a = (sel == SEL_A_FIRST) || (sel == SEL_A_SECOND);
        wire from_gram = (sel == SEL_GRAM_FIRST) || (sel == SEL_GRAM_SECOND);
        wire second = (sel == SEL_A_SECOND) || (sel == SEL_GRAM_SECOND);
        wire conj = from_ldl ? ldl_conj : 1'b1;
        reg [TAG_W-1:0] tag;
        reg [SOURCE_W-1:0] source;

        always @(*) begin
          if (from_ldl) begin
            tag = ldl_tag;
            source = `DL_CHAN_SRC_LDL;
          end else if (from_a) begin
            tag = a_tag[second*TAG_W+:TAG_W];
            source = `DL_CHAN_SRC_A;
          end else begin
            tag = gram_tag[second*TAG_W+:TAG_W];
            source = `DL_CHAN_SRC_GRAM;
          end
        end

        assign label[h] = {source, tag};
        assign busy[h]  = sel != SEL_NONE;

        for (k = h * HALF; k < (h + 1) * HALF; k = k + 1) begin : g_lane
          wire [HS_W-1:0] gram_ar = gram_a_re[(second*N+k)*HS_W+:HS_W];
          wire [HS_W-1:0] gram_ai = gram_a_im[(second*N+k)*HS_W+:HS_W];
          wire [HS_W-1:0] gram_br = gram_b_re[(second*N+k)*HS_W+:HS_W];
          wire [HS_W-1:0] gram_bi = gram_b_im[(second*N+k)*HS_W+:HS_W];
          reg [A_W-1:0] op_a_re;
          reg [A_W-1:0] op_a_im;
          reg [B_W-1:0] op_b_re;
          reg [B_W-1:0] op_b_im;

          always @(*) begin
            if (from_ldl) begin
              op_a_re = ldl_a_re[k*A_W+:A_W];
              op_a_im = ldl_a_im[k*A_W+:A_W];
              op_b_re = ldl_b_re[k*B_W+:B_W];
              op_b_im = ldl_b_im[k*B_W+:B_W];
            end else if (from_a) begin
              op_a_re = a_a_re[(second*N+k)*A_W+:A_W];
              op_a_im = a_a_im[(second*N+k)*A_W+:A_W];
              op_b_re = a_b_re[(second*N+k)*B_W+:B_W];
              op_b_im = a_b_im[(second*N+k)*B_W+:B_W];
            end else if (from_gram) begin
              op_a_re = {{(A_W - HS_W) {gram_ar[HS_W-1]}}, gram_ar};
              op_a_im = {{(A_W - HS_W) {gram_ai[HS_W-1]}}, gram_ai};
              op_b_re = {{(B_W - HS_W) {gram_br[HS_W-1]}}, gram_br};
              op_b_im = {{(B_W - HS_W) {gram_bi[HS_W-1]}}, gram_bi};
            end else begin
              op_a_re = {A_W{1'b0}};
              op_a_im = {A_W{1'b0}};
              op_b_re = {B_W{1'b0}};
              op_b_im = {B_W{1'b0}};
            end
          end

          dl_chan_cmac #(
              .A_W(A_W),
              .B_W(B_W),
              .SHIFT_W(SHIFT_W),
              .LANE_W(LANE_W)
          ) u_mac (
              .clk(clk),
              .in_conj(conj),
              .in_shift(from_a ? a_shift[k*SHIFT_W+:SHIFT_W] : {SHIFT_W{1'b0}}),
              .in_a_re(op_a_re),
              .in_a_im(op_a_im),
              .in_b_re(op_b_re),
              .in_b_im(op_b_im),
              .out_re(lane_re[k*LANE_W+:LANE_W]),
              .out_im(lane_im[k*LANE_W+:LANE_W])
          );
        end
      end

      // Valid, source and tag of each half beside the lanes. A group whose
      // halves hold the same operation sums them into one result.
      wire whole = (select_reg[2*g] == select_reg[2*g+1]) && (select_reg[2*g] != SEL_NONE);
      reg [LANE_STAGES:0] valid_low_reg;
      reg [LANE_STAGES:0] valid_high_reg;
      reg [LANE_STAGES:0] whole_reg;
      reg [LABEL_W-1:0] label_low_reg[0:LANE_STAGES];
      reg [LABEL_W-1:0] label_high_reg[0:LANE_STAGES];
      integer t;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_low_reg  <= {(LANE_STAGES + 1) {1'b0}};
          valid_high_reg <= {(LANE_STAGES + 1) {1'b0}};
        end else begin
          valid_low_reg  <= {valid_low_reg[LANE_STAGES-1:0], busy[0]};
          valid_high_reg <= {valid_high_reg[LANE_STAGES-1:0], busy[1] && !whole};
        end
        whole_reg <= {whole_reg[LANE_STAGES-1:0], whole};
        label_low_reg[0] <= label[0];
        label_high_reg[0] <= label[1];
        for (t = 1; t <= LANE_STAGES; t = t + 1) begin
          label_low_reg[t]  <= label_low_reg[t-1];
          label_high_reg[t] <= label_high_reg[t-1];
        end
      end

      // Partial sums of each quarter, real parts then imaginary parts
      reg [8*QUARTER*SUM_W-1:0] terms;
      wire [8*SUM_W-1:0] quarter_sum;

      always @(*) begin
        for (t = 0; t < N; t = t + 1) begin
          terms[((t/QUARTER)*QUARTER+t%QUARTER)*SUM_W+:SUM_W] = {
            {(SUM_W - LANE_W) {lane_re[t*LANE_W+LANE_W-1]}}, lane_re[t*LANE_W+:LANE_W]
          };
          terms[((4+t/QUARTER)*QUARTER+t%QUARTER)*SUM_W+:SUM_W] = {
            {(SUM_W - LANE_W) {lane_im[t*LANE_W+LANE_W-1]}}, lane_im[t*LANE_W+:LANE_W]
          };
        end
      end

      dl_sum_tree #(
          .LANES(8),
          .TERMS(QUARTER),
          .W(SUM_W)
      ) u_quarters (
          .clk(clk),
          .in_terms(terms),
          .out_sum(quarter_sum)
      );

      // Halves, and the whole group where one operation holds both
      wire [SUM_W-1:0] low_re = quarter_sum[0*SUM_W+:SUM_W] + quarter_sum[1*SUM_W+:SUM_W];
      wire [SUM_W-1:0] high_re = quarter_sum[2*SUM_W+:SUM_W] + quarter_sum[3*SUM_W+:SUM_W];
      wire [SUM_W-1:0] low_im = quarter_sum[4*SUM_W+:SUM_W] + quarter_sum[5*SUM_W+:SUM_W];
      wire [SUM_W-1:0] high_im = quarter_sum[6*SUM_W+:SUM_W] + quarter_sum[7*SUM_W+:SUM_W];

      assign res_valid[2*g] = valid_low_reg[LANE_STAGES];
      assign res_valid[2*g+1] = valid_high_reg[LANE_STAGES];
      assign res_source[2*g*SOURCE_W+:SOURCE_W] = label_low_reg[LANE_STAGES][LABEL_W-1:TAG_W];
      assign res_source[(2*g+1)*SOURCE_W+:SOURCE_W] = label_high_reg[LANE_STAGES][LABEL_W-1:TAG_W];
      assign res_tag[2*g*TAG_W+:TAG_W] = label_low_reg[LANE_STAGES][TAG_W-1:0];
      assign res_tag[(2*g+1)*TAG_W+:TAG_W] = label_high_reg[LANE_STAGES][TAG_W-1:0];
      assign res_re[2*g*SUM_W+:SUM_W] = whole_reg[LANE_STAGES] ? low_re + high_re : low_re;
      assign res_im[2*g*SUM_W+:SUM_W] = whole_reg[LANE_STAGES] ? low_im + high_im : low_im;
      assign res_re[(2*g+1)*SUM_W+:SUM_W] = high_re;
      assign res_im[(2*g+1)*SUM_W+:SUM_W] = high_im;
    end
  endgenerate

endmodule
