// LDL^H factorization and inverse of dl_chan
//
// We factor M = G + diag(Lambda) column by column into the unnormalized
// columns U and the unit triangle L, invert the triangle into W and form
// A = W^H D^-1 W. Every element of U and W is one dot product of up to
// N_LAYERS complex terms on a shared multiplier array, issued in a fixed
// order and held back by valid bits until its operands are written. L
// columns are scaled by the pivot reciprocals in a small unit of their own,
// and A goes two entries per cycle once every pivot and row of W is known.
`include "dl_defs.vh"

module dl_chan_ldl #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [N_LAYERS*N_LAYERS*2*`DL_GZ_W-1:0] gmat,
    input wire [N_LAYERS*`DL_CHAN_LAMBDA_W-1:0] lambda,
    input wire a_hold,

    output wire rcp_req_valid,
    output wire [`DL_CHAN_RCP_IN_W-1:0] rcp_req_x,
    output wire [$clog2(N_LAYERS)-1:0] rcp_req_index,
    input wire rcp_valid,
    input wire [$clog2(N_LAYERS)-1:0] rcp_index,
    input wire [`DL_RCP_W-1:0] rcp_m,
    input wire [`DL_RCP_E_W-1:0] rcp_e,

    output wire [N_LAYERS*N_LAYERS*2*`DL_CHAN_A_W-1:0] amat,
    output wire [N_LAYERS-1:0] dropped,
    output wire [`DL_CHAN_FRAC_W-1:0] a_frac,
    output wire done
);

  localparam LAMBDA_W = `DL_CHAN_LAMBDA_W;
  localparam LAMBDA_FRAC = `DL_CHAN_LAMBDA_FRAC;
  localparam A_W = `DL_CHAN_A_W;
  localparam A_SPAN = `DL_CHAN_A_SPAN;
  localparam L_FRAC = `DL_CHAN_L_FRAC;
  localparam PIVOT_DROP = `DL_CHAN_PIVOT_DROP;
  localparam FRAC_W = `DL_CHAN_FRAC_W;
  localparam RCP_IN_W = `DL_CHAN_RCP_IN_W;
  // f = 2 + min(max e, min e + 20)
  localparam [FRAC_W-1:0] FRAC_HEAD = 2;
  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam GZ_W = `DL_GZ_W;
  localparam G_ENTRY_W = 2 * GZ_W;
  localparam G_ROW_W = N * G_ENTRY_W;
  localparam U_W = `DL_CHAN_U_W;
  localparam L_W = `DL_CHAN_L_W;
  // M_jj is below 2^31, so the pivot test looks at 32 bits of it
  localparam M_DIAG_W = 32;
  // Entry counts of a triangle up to N (N + 1) / 2
  localparam COUNT_W = 2 * IDX_W + 1;
  localparam U_ROW_W = N * U_W;
  localparam L_ROW_W = N * L_W;
  localparam OP_A_W = U_W;
  localparam OP_B_W = L_W;
  localparam PROD_W = OP_A_W + OP_B_W;
  localparam LANE_W = PROD_W + 1;
  localparam SUM_W = LANE_W + IDX_W + 1;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_U = 2'd0, PH_W = 2'd1, PH_A = 2'd2, PH_IDLE = 2'd3;
  localparam [U_W-1:0] U_MAX = {1'b0, {(U_W - 1) {1'b1}}};
  localparam [IDX_W:0] TWO = 2;
  localparam [L_W-1:0] L_MAX = {1'b0, {(L_W - 1) {1'b1}}};
  localparam [L_W-1:0] W_ONE = 1 << L_FRAC;

  // Layer counts never exceed N_LAYERS
  reg [`DL_LAYERS_W-1:0] layers_reg;
  wire [IDX_W:0] count = layers_reg[IDX_W:0];
  wire [COUNT_W-1:0] count_wide = {{(COUNT_W - IDX_W - 1) {1'b0}}, count};

  // Factor storage, entry (r, c) of a matrix at (r*N+c) times the entry width
  // Every entry is a register of its own with its own write enable, because
  // row arrays with column-slice writes are inferred as memories.
  reg [N*N*U_W-1:0] u_re_reg;
  reg [N*N*U_W-1:0] u_im_reg;
  reg [N*N*L_W-1:0] l_re_reg;
  reg [N*N*L_W-1:0] l_im_reg;
  reg [N*N*L_W-1:0] w_re_reg;
  reg [N*N*L_W-1:0] w_im_reg;
  reg [N*N*A_W-1:0] a_re_reg;
  reg [N*N*A_W-1:0] a_im_reg;
  reg [N-1:0] u_valid_reg[0:N-1];
  reg [N-1:0] l_valid_reg[0:N-1];
  reg [N-1:0] w_valid_reg[0:N-1];
  reg [M_W-1:0] pivot_m_reg[0:N-1];
  reg [E_W-1:0] pivot_e_reg[0:N-1];
  reg [N-1:0] pivot_valid_reg;
  reg [N-1:0] dropped_reg;
  reg [E_W-1:0] min_e_reg;
  reg [E_W-1:0] max_e_reg;
  reg kept_any_reg;
  reg [COUNT_W-1:0] a_count_reg;
  reg [COUNT_W-1:0] w_count_reg;
  reg busy_reg;

  // Masks
  function automatic [N-1:0] below;
    input [IDX_W:0] limit;
    integer b;
    begin
      for (b = 0; b < N; b = b + 1) begin
        below[b] = b < limit;
      end
    end
  endfunction

  function automatic [N-1:0] between;
    input [IDX_W:0] low;
    input [IDX_W:0] high;
    integer b;
    begin
      for (b = 0; b < N; b = b + 1) begin
        between[b] = (b >= low) && (b < high);
      end
    end
  endfunction

  // Issue order: U column j, W row j, ..., then the upper triangle of A
  reg [PHASE_W-1:0] phase_reg;
  reg [IDX_W-1:0] major_reg;
  reg [IDX_W-1:0] minor_reg;

  wire [IDX_W:0] major = {1'b0, major_reg};
  wire [31:0] major_position = {{(32 - IDX_W) {1'b0}}, major_reg};
  wire [31:0] minor_position = {{(32 - IDX_W) {1'b0}}, minor_reg};
  wire [IDX_W:0] minor = {1'b0, minor_reg};
  wire last_index_major = major == count - 1'b1;
  wire last_index_minor = minor == count - 1'b1;

  wire [N-1:0] w_column_valid;
  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_wcol
      assign w_column_valid[gi] = w_valid_reg[gi][minor_reg];
    end
  endgenerate

  wire [N-1:0] l_row_need = below(major);
  wire l_row_ok = (l_valid_reg[major_reg] & l_row_need) == l_row_need;
  wire u_row_ok = (u_valid_reg[minor_reg] & l_row_need) == l_row_need;
  wire [N-1:0] w_col_need = between(minor + 1'b1, major);
  wire w_col_ok = (w_column_valid & w_col_need) == w_col_need;
  wire factor_done = (pivot_valid_reg == below(
      count
  )) && (w_count_reg == ((count_wide * (count_wide - 1'b1)) >> 1));

  reg issue_ok;
  always @(*) begin
    case (phase_reg)
      PH_U: issue_ok = l_row_ok && u_row_ok;
      PH_W: issue_ok = l_row_ok && w_col_ok;
      PH_A: issue_ok = factor_done && !a_hold;
      default: issue_ok = 1'b0;
    endcase
  end

  wire issue = busy_reg && issue_ok;

  // A goes two entries of the upper triangle per cycle
  wire second_valid = !(last_index_minor && last_index_major);
  wire [IDX_W-1:0] second_major = last_index_minor ? major_reg + 1'b1 : major_reg;
  wire [IDX_W-1:0] second_minor = last_index_minor ? major_reg + 1'b1 : minor_reg + 1'b1;
  wire second_last_minor = {1'b0, second_minor} == count - 1'b1;
  wire second_last_major = {1'b0, second_major} == count - 1'b1;
  wire pair_end = !second_valid || (second_last_minor && second_last_major);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PH_IDLE;
      major_reg <= {IDX_W{1'b0}};
      minor_reg <= {IDX_W{1'b0}};
    end else if (start) begin
      phase_reg <= PH_U;
      major_reg <= {IDX_W{1'b0}};
      minor_reg <= {IDX_W{1'b0}};
    end else if (issue) begin
      case (phase_reg)
        PH_U: begin
          if (!last_index_minor) begin
            minor_reg <= minor_reg + 1'b1;
          end else if (major_reg != {IDX_W{1'b0}}) begin
            phase_reg <= PH_W;
            minor_reg <= {IDX_W{1'b0}};
          end else if (last_index_major) begin
            phase_reg <= PH_A;
            major_reg <= {IDX_W{1'b0}};
            minor_reg <= {IDX_W{1'b0}};
          end else begin
            major_reg <= major_reg + 1'b1;
            minor_reg <= major_reg + 1'b1;
          end
        end
        PH_W: begin
          if (minor_reg != major_reg - 1'b1) begin
            minor_reg <= minor_reg + 1'b1;
          end else if (last_index_major) begin
            phase_reg <= PH_A;
            major_reg <= {IDX_W{1'b0}};
            minor_reg <= {IDX_W{1'b0}};
          end else begin
            phase_reg <= PH_U;
            major_reg <= major_reg + 1'b1;
            minor_reg <= major_reg + 1'b1;
          end
        end
        PH_A: begin
          if (pair_end) begin
            phase_reg <= PH_IDLE;
          end else if (second_last_minor) begin
            major_reg <= second_major + 1'b1;
            minor_reg <= second_major + 1'b1;
          end else begin
            major_reg <= second_major;
            minor_reg <= second_minor + 1'b1;
          end
        end
        default: phase_reg <= PH_IDLE;
      endcase
    end
  end

  // Operand stage
  reg op_valid_reg;
  reg [PHASE_W-1:0] op_phase_reg;
  reg [IDX_W-1:0] op_row_reg;
  reg [IDX_W-1:0] op_col_reg;
  reg op_conj_reg;
  reg [N*OP_A_W-1:0] op_a_re_reg;
  reg [N*OP_A_W-1:0] op_a_im_reg;
  reg [N*OP_B_W-1:0] op_b_re_reg;
  reg [N*OP_B_W-1:0] op_b_im_reg;

  wire [FRAC_W-1:0] span_limit = {1'b0, min_e_reg} + A_SPAN;
  wire [FRAC_W-1:0] frac = !kept_any_reg ? {FRAC_W{1'b0}} :
      ({1'b0, max_e_reg} < span_limit) ? {1'b0, max_e_reg} + FRAC_HEAD : span_limit + FRAC_HEAD;

  integer t;

  // Operand rows, U by minor, L by major and column minor of W
  wire [N*U_W-1:0] u_re_minor = u_re_reg[minor_reg*U_ROW_W+:U_ROW_W];
  wire [N*U_W-1:0] u_im_minor = u_im_reg[minor_reg*U_ROW_W+:U_ROW_W];
  wire [N*L_W-1:0] l_re_major = l_re_reg[major_reg*L_ROW_W+:L_ROW_W];
  wire [N*L_W-1:0] l_im_major = l_im_reg[major_reg*L_ROW_W+:L_ROW_W];
  wire [N*L_W-1:0] w_re_minor;
  wire [N*L_W-1:0] w_im_minor;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_w_column
      wire [N*L_W-1:0] w_re_row = w_re_reg[gi*L_ROW_W+:L_ROW_W];
      wire [N*L_W-1:0] w_im_row = w_im_reg[gi*L_ROW_W+:L_ROW_W];
      assign w_re_minor[gi*L_W+:L_W] = w_re_row[minor_reg*L_W+:L_W];
      assign w_im_minor[gi*L_W+:L_W] = w_im_row[minor_reg*L_W+:L_W];
    end
  endgenerate
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= issue && (phase_reg != PH_A);
    end
    op_phase_reg <= phase_reg;
    op_conj_reg  <= phase_reg == PH_U;
    // U(i, j): row i of U with row j of L. W(j, k): row j of L with column k of W.
    case (phase_reg)
      PH_U: begin
        op_row_reg <= minor_reg;
        op_col_reg <= major_reg;
      end
      default: begin
        op_row_reg <= major_reg;
        op_col_reg <= minor_reg;
      end
    endcase
    for (t = 0; t < N; t = t + 1) begin
      case (phase_reg)
        PH_U: begin
          if (t < major_position) begin
            op_a_re_reg[t*OP_A_W+:OP_A_W] <= u_re_minor[t*U_W+:U_W];
            op_a_im_reg[t*OP_A_W+:OP_A_W] <= u_im_minor[t*U_W+:U_W];
            op_b_re_reg[t*OP_B_W+:OP_B_W] <= l_re_major[t*L_W+:L_W];
            op_b_im_reg[t*OP_B_W+:OP_B_W] <= l_im_major[t*L_W+:L_W];
          end else begin
            op_a_re_reg[t*OP_A_W+:OP_A_W] <= {OP_A_W{1'b0}};
            op_a_im_reg[t*OP_A_W+:OP_A_W] <= {OP_A_W{1'b0}};
            op_b_re_reg[t*OP_B_W+:OP_B_W] <= {OP_B_W{1'b0}};
            op_b_im_reg[t*OP_B_W+:OP_B_W] <= {OP_B_W{1'b0}};
          end
        end
        default: begin
          if ((t >= minor_position) && (t < major_position)) begin
            op_a_re_reg[t*OP_A_W+:OP_A_W] <= wide_l(l_re_major[t*L_W+:L_W]);
            op_a_im_reg[t*OP_A_W+:OP_A_W] <= wide_l(l_im_major[t*L_W+:L_W]);
            op_b_re_reg[t*OP_B_W+:OP_B_W] <= (t == minor_position) ? W_ONE : w_re_minor[t*L_W+:L_W];
            op_b_im_reg[t*OP_B_W+:OP_B_W] <= (t == minor_position) ? {L_W{1'b0}} : w_im_minor[t*L_W+:L_W];
          end else begin
            op_a_re_reg[t*OP_A_W+:OP_A_W] <= {OP_A_W{1'b0}};
            op_a_im_reg[t*OP_A_W+:OP_A_W] <= {OP_A_W{1'b0}};
            op_b_re_reg[t*OP_B_W+:OP_B_W] <= {OP_B_W{1'b0}};
            op_b_im_reg[t*OP_B_W+:OP_B_W] <= {OP_B_W{1'b0}};
          end
        end
      endcase
    end
  end

  function automatic [OP_A_W-1:0] wide_l;
    input [L_W-1:0] value;
    begin
      wide_l = {{(OP_A_W - L_W) {value[L_W-1]}}, value};
    end
  endfunction

  // Products and lane sums (a*conj(b) for U, a*b for W). The lane takes L or
  // W as its left operand, so its conj(a)*b is the a*conj(b) wanted here.
  wire [N*LANE_W-1:0] lane_re;
  wire [N*LANE_W-1:0] lane_im;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lane
      dl_chan_cmul #(
          .A_W  (OP_B_W),
          .B_W  (OP_A_W),
          .OUT_W(LANE_W)
      ) u_lane (
          .clk(clk),
          .in_conj(op_conj_reg),
          .in_a_re(op_b_re_reg[gi*OP_B_W+:OP_B_W]),
          .in_a_im(op_b_im_reg[gi*OP_B_W+:OP_B_W]),
          .in_b_re(op_a_re_reg[gi*OP_A_W+:OP_A_W]),
          .in_b_im(op_a_im_reg[gi*OP_A_W+:OP_A_W]),
          .out_re(lane_re[gi*LANE_W+:LANE_W]),
          .out_im(lane_im[gi*LANE_W+:LANE_W])
      );
    end
  endgenerate

  reg prod_valid_reg;
  reg [PHASE_W-1:0] prod_phase_reg;
  reg [IDX_W-1:0] prod_row_reg;
  reg [IDX_W-1:0] prod_col_reg;
  reg lane_valid_reg;
  reg [PHASE_W-1:0] lane_phase_reg;
  reg [IDX_W-1:0] lane_row_reg;
  reg [IDX_W-1:0] lane_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
      lane_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= op_valid_reg;
      lane_valid_reg <= prod_valid_reg;
    end
    prod_phase_reg <= op_phase_reg;
    prod_row_reg   <= op_row_reg;
    prod_col_reg   <= op_col_reg;
    lane_phase_reg <= prod_phase_reg;
    lane_row_reg   <= prod_row_reg;
    lane_col_reg   <= prod_col_reg;
  end

  // U and W: sum, round and saturate
  reg [SUM_W-1:0] part_re_reg[0:3];
  reg [SUM_W-1:0] part_im_reg[0:3];
  reg [SUM_W-1:0] sum_re_reg;
  reg [SUM_W-1:0] sum_im_reg;
  reg part_valid_reg;
  reg sum_valid_reg;
  reg [PHASE_W-1:0] part_phase_reg;
  reg [PHASE_W-1:0] sum_phase_reg;
  reg [IDX_W-1:0] part_row_reg;
  reg [IDX_W-1:0] part_col_reg;
  reg [IDX_W-1:0] sum_row_reg;
  reg [IDX_W-1:0] sum_col_reg;

  reg [SUM_W-1:0] quarter_re[0:3];
  reg [SUM_W-1:0] quarter_im[0:3];
  integer q;
  always @(*) begin
    for (q = 0; q < 4; q = q + 1) begin
      quarter_re[q] = {SUM_W{1'b0}};
      quarter_im[q] = {SUM_W{1'b0}};
      for (t = 0; t < N; t = t + 1) begin
        if (t % 4 == q) begin
          quarter_re[q] = quarter_re[q] + {{(SUM_W - LANE_W) {lane_re[t*LANE_W+LANE_W-1]}},
                                           lane_re[t*LANE_W+:LANE_W]};
          quarter_im[q] = quarter_im[q] + {{(SUM_W - LANE_W) {lane_im[t*LANE_W+LANE_W-1]}},
                                           lane_im[t*LANE_W+:LANE_W]};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
      sum_valid_reg  <= 1'b0;
    end else begin
      part_valid_reg <= lane_valid_reg;
      sum_valid_reg  <= part_valid_reg;
    end
    for (q = 0; q < 4; q = q + 1) begin
      part_re_reg[q] <= quarter_re[q];
      part_im_reg[q] <= quarter_im[q];
    end
    part_phase_reg <= lane_phase_reg;
    part_row_reg <= lane_row_reg;
    part_col_reg <= lane_col_reg;
    sum_re_reg <= part_re_reg[0] + part_re_reg[1] + part_re_reg[2] + part_re_reg[3];
    sum_im_reg <= part_im_reg[0] + part_im_reg[1] + part_im_reg[2] + part_im_reg[3];
    sum_phase_reg <= part_phase_reg;
    sum_row_reg <= part_row_reg;
    sum_col_reg <= part_col_reg;
  end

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

  // M entry of the element in the sum stage
  // Row first, then the entry, so both selects are a plain index times a
  // width. Yosys maps those onto mux trees, while a summed index becomes a
  // shifter over all of gmat.
  wire [G_ROW_W-1:0] m_row = gmat[sum_row_reg*G_ROW_W+:G_ROW_W];
  wire [G_ENTRY_W-1:0] m_entry = m_row[sum_col_reg*G_ENTRY_W+:G_ENTRY_W];
  wire [GZ_W-1:0] m_re = m_entry[GZ_W-1:0];
  wire [GZ_W-1:0] m_im = m_entry[G_ENTRY_W-1:GZ_W];
  wire sum_diagonal = sum_row_reg == sum_col_reg;
  wire [LAMBDA_W-1:0] lambda_entry = lambda[sum_col_reg*LAMBDA_W+:LAMBDA_W];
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
      res_valid_reg <= sum_valid_reg;
    end
    res_is_u_reg <= sum_phase_reg == PH_U;
    res_row_reg  <= sum_row_reg;
    res_col_reg  <= sum_col_reg;
    if (sum_phase_reg == PH_U) begin
      res_re_reg <= sat_u(m_full_re - round_l(sum_re_reg));
      res_im_reg <= sat_u(m_full_im - round_l(sum_im_reg));
    end else begin
      res_re_reg <= {{(U_W - L_W) {1'b0}}, sat_l(-round_l(sum_re_reg))};
      res_im_reg <= {{(U_W - L_W) {1'b0}}, sat_l(-round_l(sum_im_reg))};
    end
    // Pivot dropped when D_j <= M_jj >> 12
    res_drop_reg <= $signed(
        sat_u(m_full_re - round_l(sum_re_reg))
    ) <= $signed(
        {{(U_W - M_DIAG_W + PIVOT_DROP) {1'b0}}, m_full_re[M_DIAG_W-1:PIVOT_DROP]}
    );
  end

  wire pivot_out = res_valid_reg && res_is_u_reg && (res_row_reg == res_col_reg);

  assign rcp_req_valid = pivot_out;
  assign rcp_req_x = {{(RCP_IN_W - U_W) {res_re_reg[U_W-1]}}, res_re_reg};
  assign rcp_req_index = res_col_reg;

  // A term units
  wire [N*N*L_W-1:0] w_re_flat;
  wire [N*N*L_W-1:0] w_im_flat;
  wire [N*M_W-1:0] pivot_m_flat;
  wire [N*E_W-1:0] pivot_e_flat;
  wire first_valid;
  wire [IDX_W-1:0] first_row;
  wire [IDX_W-1:0] first_col;
  wire [A_W-1:0] first_re;
  wire [A_W-1:0] first_im;
  wire pair_valid;
  wire [IDX_W-1:0] pair_row;
  wire [IDX_W-1:0] pair_col;
  wire [A_W-1:0] pair_re;
  wire [A_W-1:0] pair_im;

  assign w_re_flat = w_re_reg;
  assign w_im_flat = w_im_reg;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_flat
      assign pivot_m_flat[gi*M_W+:M_W] = pivot_m_reg[gi];
      assign pivot_e_flat[gi*E_W+:E_W] = pivot_e_reg[gi];
    end
  endgenerate

  dl_chan_ainv #(
      .N_LAYERS(N_LAYERS),
      .L_W(L_W),
      .A_W(A_W)
  ) u_ainv (
      .clk(clk),
      .rst_n(rst_n),
      .issue(issue && (phase_reg == PH_A)),
      .second_valid(second_valid),
      .first_row_in(major_reg),
      .first_col_in(minor_reg),
      .second_row_in(second_major),
      .second_col_in(second_minor),
      .count(count),
      .dropped(dropped_reg),
      .frac(frac),
      .pivot_m(pivot_m_flat),
      .pivot_e(pivot_e_flat),
      .w_re(w_re_flat),
      .w_im(w_im_flat),
      .first_valid(first_valid),
      .first_row(first_row),
      .first_col(first_col),
      .first_re(first_re),
      .first_im(first_im),
      .pair_valid(pair_valid),
      .pair_row(pair_row),
      .pair_col(pair_col),
      .pair_re(pair_re),
      .pair_im(pair_im)
  );

  // L columns, one row per cycle once the pivot is known
  reg [IDX_W-1:0] lcol_reg;
  reg [IDX_W-1:0] lrow_reg;
  reg lcol_active_reg;

  wire [IDX_W:0] lrow = {1'b0, lrow_reg};
  wire l_go = busy_reg && lcol_active_reg && pivot_valid_reg[lcol_reg] && u_valid_reg[lrow_reg][lcol_reg];
  wire l_last_row = lrow == count - 1'b1;
  wire l_last_col = {1'b0, lcol_reg} + TWO >= count;

  always @(posedge clk) begin
    if (!rst_n) begin
      lcol_reg <= {IDX_W{1'b0}};
      lrow_reg <= {IDX_W{1'b0}};
      lcol_active_reg <= 1'b0;
    end else if (start) begin
      lcol_reg <= {IDX_W{1'b0}};
      lrow_reg <= {{(IDX_W - 1) {1'b0}}, 1'b1};
      lcol_active_reg <= layers > 1;
    end else if (l_go) begin
      if (!l_last_row) begin
        lrow_reg <= lrow_reg + 1'b1;
      end else if (l_last_col) begin
        lcol_active_reg <= 1'b0;
      end else begin
        lcol_reg <= lcol_reg + 1'b1;
        lrow_reg <= lcol_reg + TWO[IDX_W-1:0];
      end
    end
  end

  wire lq_valid;
  wire [IDX_W-1:0] lq_row;
  wire [IDX_W-1:0] lq_col;
  wire [L_W-1:0] lq_re;
  wire [L_W-1:0] lq_im;

  wire [N*U_W-1:0] u_re_lrow = u_re_reg[lrow_reg*U_ROW_W+:U_ROW_W];
  wire [N*U_W-1:0] u_im_lrow = u_im_reg[lrow_reg*U_ROW_W+:U_ROW_W];

  dl_chan_lscale #(
      .N_LAYERS(N_LAYERS),
      .U_W(U_W),
      .L_W(L_W)
  ) u_lscale (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(l_go),
      .in_row(lrow_reg),
      .in_col(lcol_reg),
      .in_u_re(u_re_lrow[lcol_reg*U_W+:U_W]),
      .in_u_im(u_im_lrow[lcol_reg*U_W+:U_W]),
      .in_m(pivot_m_reg[lcol_reg]),
      .in_e(pivot_e_reg[lcol_reg]),
      .out_valid(lq_valid),
      .out_row(lq_row),
      .out_col(lq_col),
      .out_re(lq_re),
      .out_im(lq_im)
  );

  // Write-back
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < N; r = r + 1) begin
        u_valid_reg[r] <= {N{1'b0}};
        l_valid_reg[r] <= {N{1'b0}};
        w_valid_reg[r] <= {N{1'b0}};
      end
      pivot_valid_reg <= {N{1'b0}};
      dropped_reg <= {N{1'b0}};
      min_e_reg <= {E_W{1'b1}};
      max_e_reg <= {E_W{1'b0}};
      kept_any_reg <= 1'b0;
      a_count_reg <= {COUNT_W{1'b0}};
      w_count_reg <= {COUNT_W{1'b0}};
    end else if (start) begin
      for (r = 0; r < N; r = r + 1) begin
        u_valid_reg[r] <= {N{1'b0}};
        l_valid_reg[r] <= {N{1'b0}};
        w_valid_reg[r] <= {N{1'b0}};
      end
      pivot_valid_reg <= {N{1'b0}};
      dropped_reg <= {N{1'b0}};
      min_e_reg <= {E_W{1'b1}};
      max_e_reg <= {E_W{1'b0}};
      kept_any_reg <= 1'b0;
      a_count_reg <= {COUNT_W{1'b0}};
      w_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (res_valid_reg && res_is_u_reg) begin
        u_valid_reg[res_row_reg][res_col_reg] <= 1'b1;
        if (res_row_reg == res_col_reg) begin
          dropped_reg[res_col_reg] <= res_drop_reg;
        end
      end
      if (res_valid_reg && !res_is_u_reg) begin
        w_valid_reg[res_row_reg][res_col_reg] <= 1'b1;
        w_count_reg <= w_count_reg + 1'b1;
      end
      if (lq_valid) begin
        l_valid_reg[lq_row][lq_col] <= 1'b1;
      end
      if (rcp_valid) begin
        pivot_valid_reg[rcp_index] <= 1'b1;
        if (!dropped_reg[rcp_index] && (rcp_e < min_e_reg)) begin
          min_e_reg <= rcp_e;
        end
        if (!dropped_reg[rcp_index] && (rcp_e > max_e_reg)) begin
          max_e_reg <= rcp_e;
        end
        if (!dropped_reg[rcp_index]) begin
          kept_any_reg <= 1'b1;
        end
      end
      a_count_reg <= a_count_reg + first_valid + pair_valid;
    end
  end

  always @(posedge clk) begin
    if (rcp_valid) begin
      pivot_m_reg[rcp_index] <= dropped_reg[rcp_index] ? {M_W{1'b0}} : rcp_m;
      pivot_e_reg[rcp_index] <= dropped_reg[rcp_index] ? {E_W{1'b0}} : rcp_e;
    end
  end

  // Entry writes, one enable per entry from one-hot row and column decodes
  wire [N-1:0] res_row_hot = {{(N - 1) {1'b0}}, 1'b1} << res_row_reg;
  wire [N-1:0] res_col_hot = {{(N - 1) {1'b0}}, 1'b1} << res_col_reg;
  wire [N-1:0] lq_row_hot = {{(N - 1) {1'b0}}, 1'b1} << lq_row;
  wire [N-1:0] lq_col_hot = {{(N - 1) {1'b0}}, 1'b1} << lq_col;
  wire [N-1:0] first_row_hot = {{(N - 1) {1'b0}}, 1'b1} << first_row;
  wire [N-1:0] first_col_hot = {{(N - 1) {1'b0}}, 1'b1} << first_col;
  wire [N-1:0] pair_row_hot = {{(N - 1) {1'b0}}, 1'b1} << pair_row;
  wire [N-1:0] pair_col_hot = {{(N - 1) {1'b0}}, 1'b1} << pair_col;
  wire u_write = res_valid_reg && res_is_u_reg;
  wire w_write = res_valid_reg && !res_is_u_reg;
  wire [A_W-1:0] first_im_neg = -first_im;
  wire [A_W-1:0] pair_im_neg = -pair_im;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_write_row
      genvar gj;
      for (gj = 0; gj < N; gj = gj + 1) begin : g_write_entry
        wire res_here = res_row_hot[gi] && res_col_hot[gj];
        wire lq_here = lq_row_hot[gi] && lq_col_hot[gj];
        wire first_lower = first_valid && first_col_hot[gi] && first_row_hot[gj];
        wire first_upper = first_valid && first_row_hot[gi] && first_col_hot[gj];
        wire pair_lower = pair_valid && pair_col_hot[gi] && pair_row_hot[gj];
        wire pair_upper = pair_valid && pair_row_hot[gi] && pair_col_hot[gj];

        always @(posedge clk) begin
          if (u_write && res_here) begin
            u_re_reg[(gi*N+gj)*U_W+:U_W] <= res_re_reg;
            u_im_reg[(gi*N+gj)*U_W+:U_W] <= res_im_reg;
          end
          if (w_write && res_here) begin
            w_re_reg[(gi*N+gj)*L_W+:L_W] <= res_re_reg[L_W-1:0];
            w_im_reg[(gi*N+gj)*L_W+:L_W] <= res_im_reg[L_W-1:0];
          end
          if (lq_valid && lq_here) begin
            l_re_reg[(gi*N+gj)*L_W+:L_W] <= lq_re;
            l_im_reg[(gi*N+gj)*L_W+:L_W] <= lq_im;
          end
          // The term units return conj(A_lm), so A_ml directly and A_lm by
          // negation. On the diagonal both meet one entry and the upper wins.
          if (first_lower) begin
            a_re_reg[(gi*N+gj)*A_W+:A_W] <= first_re;
            a_im_reg[(gi*N+gj)*A_W+:A_W] <= first_im;
          end
          if (first_upper) begin
            a_re_reg[(gi*N+gj)*A_W+:A_W] <= first_re;
            a_im_reg[(gi*N+gj)*A_W+:A_W] <= first_im_neg;
          end
          if (pair_lower) begin
            a_re_reg[(gi*N+gj)*A_W+:A_W] <= pair_re;
            a_im_reg[(gi*N+gj)*A_W+:A_W] <= pair_im;
          end
          if (pair_upper) begin
            a_re_reg[(gi*N+gj)*A_W+:A_W] <= pair_re;
            a_im_reg[(gi*N+gj)*A_W+:A_W] <= pair_im_neg;
          end
        end
      end
    end
  endgenerate

  // Completion
  wire [COUNT_W-1:0] a_total = (count_wide * (count_wide + 1'b1)) >> 1;
  reg done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg   <= 1'b0;
      done_reg   <= 1'b0;
      layers_reg <= {`DL_LAYERS_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg   <= 1'b1;
        layers_reg <= layers;
      end else if (busy_reg && (a_count_reg == a_total) && (a_total != {COUNT_W{1'b0}})) begin
        busy_reg <= 1'b0;
        done_reg <= 1'b1;
      end
    end
  end

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_out
      genvar gj;
      for (gj = 0; gj < N; gj = gj + 1) begin : g_entry
        assign amat[(gi*N+gj)*2*A_W+:A_W] = a_re_reg[(gi*N+gj)*A_W+:A_W];
        assign amat[(gi*N+gj)*2*A_W+A_W+:A_W] = a_im_reg[(gi*N+gj)*A_W+:A_W];
      end
    end
  endgenerate

  assign dropped = dropped_reg;
  assign a_frac = frac;
  assign done = done_reg;

endmodule
