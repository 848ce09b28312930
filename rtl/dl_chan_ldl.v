// LDL^H factorization and inverse of dl_chan
//
// We factor M = G + diag(Lambda) column by column into the unnormalized
// columns U and the unit triangle L, and invert the triangle into W. Every
// element of U and W is one dot product on a shared multiplier array, issued
// in a fixed order and held back by valid bits until its operands are
// written. U and L sit in one small RAM per column and W in one RAM per row,
// so each operand vector of a dot product is one word from every RAM. A is
// formed afterwards on its own multipliers, row by row, and the W RAMs come
// in two sets, so the next block is factored while A of this one streams out.
`include "dl_defs.vh"

module dl_chan_ldl #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire m_valid,
    input wire [$clog2(N_LAYERS)-1:0] m_row,
    input wire [N_LAYERS*2*`DL_GZ_W-1:0] m_data,
    input wire [N_LAYERS*`DL_CHAN_LAMBDA_W-1:0] lambda,

    output wire rcp_req_valid,
    output wire [`DL_CHAN_RCP_IN_W-1:0] rcp_req_x,
    output wire [$clog2(N_LAYERS)-1:0] rcp_req_index,
    input wire rcp_valid,
    input wire [$clog2(N_LAYERS)-1:0] rcp_index,
    input wire [`DL_RCP_W-1:0] rcp_m,
    input wire [`DL_RCP_E_W-1:0] rcp_e,

    output wire factored,
    output wire [N_LAYERS-1:0] dropped,
    output wire [`DL_CHAN_FRAC_W-1:0] a_frac,

    input wire a_start,
    input wire a_hold,
    output wire a_valid,
    output wire [$clog2(N_LAYERS)-1:0] a_row,
    output wire [N_LAYERS*2*`DL_CHAN_A_W-1:0] a_data
);

  localparam A_W = `DL_CHAN_A_W;
  localparam A_SPAN = `DL_CHAN_A_SPAN;
  localparam L_FRAC = `DL_CHAN_L_FRAC;
  localparam FRAC_W = `DL_CHAN_FRAC_W;
  localparam RCP_IN_W = `DL_CHAN_RCP_IN_W;
  localparam SHIFT_W = `DL_CHAN_SHIFT_W;
  // f = 2 + min(max e, min e + 20)
  localparam [FRAC_W-1:0] FRAC_HEAD = 2;
  localparam [SHIFT_W-1:0] TERM_SHIFT = 2 * `DL_CHAN_L_FRAC;
  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam GZ_W = `DL_GZ_W;
  localparam U_W = `DL_CHAN_U_W;
  localparam L_W = `DL_CHAN_L_W;
  localparam OP_A_W = U_W;
  localparam OP_B_W = L_W;
  localparam PROD_W = OP_A_W + OP_B_W;
  localparam LANE_W = PROD_W + 1;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  // W rows are kept as words of two entries, columns 2w and 2w + 1
  localparam W_WORDS = N / 2;
  localparam WORD_W = (W_WORDS > 1) ? $clog2(W_WORDS) : 1;
  localparam [31:0] LAST_ROW_WORD = N_LAYERS - 1;
  localparam [IDX_W-1:0] LAST_ROW = LAST_ROW_WORD[IDX_W-1:0];
  localparam U_WORD_W = 2 * U_W;
  localparam L_WORD_W = 2 * L_W;
  localparam W_WORD_W = 4 * L_W;
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_U = 2'd0, PH_W = 2'd1, PH_IDLE = 2'd2;
  localparam [IDX_W:0] TWO = 2;
  localparam [L_W-1:0] W_ONE = 1 << L_FRAC;

  integer t;
  genvar gi;

  // Layer counts never exceed N_LAYERS
  reg [`DL_LAYERS_W-1:0] layers_reg;
  wire [IDX_W:0] count = layers_reg[IDX_W:0];
  reg busy_reg;
  reg w_set_reg;

  reg [N-1:0] u_valid_reg[0:N-1];
  reg [N-1:0] l_valid_reg[0:N-1];
  reg [W_WORDS-1:0] w_valid_reg[0:N-1];
  reg [N-1:0] m_loaded_reg;
  reg [GZ_W-1:0] m_diag_reg[0:N-1];
  reg [M_W-1:0] pivot_m_reg[0:N-1];
  reg [E_W-1:0] pivot_e_reg[0:N-1];
  reg [N-1:0] pivot_valid_reg;
  reg [N-1:0] dropped_reg;
  reg [E_W-1:0] min_e_reg;
  reg [E_W-1:0] max_e_reg;
  reg kept_any_reg;
  reg [IDX_W:0] w_rows_reg;
  reg factored_reg;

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

  function automatic [U_W-1:0] wide_g;
    input [GZ_W-1:0] value;
    begin
      wide_g = {{(U_W - GZ_W) {value[GZ_W-1]}}, value};
    end
  endfunction

  function automatic [OP_A_W-1:0] wide_l;
    input [L_W-1:0] value;
    begin
      wide_l = {{(OP_A_W - L_W) {value[L_W-1]}}, value};
    end
  endfunction

  // Issue order: U column j, then W row j, for j = 0, 1, ...
  reg [PHASE_W-1:0] phase_reg;
  reg [IDX_W-1:0] major_reg;
  reg [IDX_W-1:0] minor_reg;

  wire [IDX_W:0] major = {1'b0, major_reg};
  wire [IDX_W:0] minor = {1'b0, minor_reg};
  wire last_index_major = major == count - 1'b1;
  wire last_index_minor = minor == count - 1'b1;
  wire [WORD_W-1:0] minor_word = minor_reg[IDX_W-1:1];

  wire [N-1:0] w_column_valid;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_wcol
      assign w_column_valid[gi] = w_valid_reg[gi][minor_word];
    end
  endgenerate

  wire [N-1:0] l_row_need = below(major);
  wire l_row_ok = (l_valid_reg[major_reg] & l_row_need) == l_row_need;
  wire u_row_ok = (u_valid_reg[minor_reg] & l_row_need) == l_row_need;
  wire [N-1:0] w_col_need = between(minor + 1'b1, major);
  wire w_col_ok = (w_column_valid & w_col_need) == w_col_need;
  // Column 0 needs only its own row of M, later columns read M from the U
  // RAMs, whose write port the M rows must have left by then
  wire m_ok = (major_reg == {IDX_W{1'b0}}) ? m_loaded_reg[minor_reg] : (&m_loaded_reg);

  reg issue_ok;
  always @(*) begin
    case (phase_reg)
      PH_U: issue_ok = l_row_ok && u_row_ok && m_ok;
      PH_W: issue_ok = l_row_ok && w_col_ok;
      default: issue_ok = 1'b0;
    endcase
  end

  wire issue = busy_reg && issue_ok;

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
            phase_reg <= PH_IDLE;
          end else begin
            major_reg <= major_reg + 1'b1;
            minor_reg <= major_reg + 1'b1;
          end
        end
        default: begin
          if (minor_reg != major_reg - 1'b1) begin
            minor_reg <= minor_reg + 1'b1;
          end else if (last_index_major) begin
            phase_reg <= PH_IDLE;
          end else begin
            phase_reg <= PH_U;
            major_reg <= major_reg + 1'b1;
            minor_reg <= major_reg + 1'b1;
          end
        end
      endcase
    end
  end

  // Factor RAMs
  //
  // U RAM k holds column k of U below the diagonal, row i at word i - k - 1,
  // and starts out with the same entries of M. L RAM k holds column k of L
  // the same way. W RAM j of each set holds row j of W, columns 2w and 2w + 1
  // in word w. The diagonals of U are never read back, and those of L and W
  // are one.
  wire [N*U_WORD_W-1:0] u_rd_data;
  wire [N*L_WORD_W-1:0] l_rd_data;
  wire [2*N*W_WORD_W-1:0] w_rd_data;

  wire res_valid;
  wire res_is_u;
  wire [IDX_W-1:0] res_row;
  wire [IDX_W-1:0] res_col;
  wire [U_W-1:0] res_re;
  wire [U_W-1:0] res_im;
  wire lq_valid;
  wire [IDX_W-1:0] lq_row;
  wire [IDX_W-1:0] lq_col;
  wire [L_W-1:0] lq_re;
  wire [L_W-1:0] lq_im;

  // Column 0 of U equals M, which is already in place
  wire u_write = res_valid && res_is_u && (res_row != res_col) && (res_col != {IDX_W{1'b0}});

  generate
    for (gi = 0; gi < N - 1; gi = gi + 1) begin : g_ul_ram
      localparam DEPTH = (N - 1 - gi < 2) ? 2 : N - 1 - gi;
      localparam AW = $clog2(DEPTH);
      wire [IDX_W-1:0] m_word = m_row - gi - 1;
      wire [IDX_W-1:0] u_word = res_row - gi - 1;
      wire [IDX_W-1:0] u_rd_word = minor_reg - gi - 1;
      wire [IDX_W-1:0] l_word = lq_row - gi - 1;
      wire [IDX_W-1:0] l_rd_word = major_reg - gi - 1;
      wire m_here = m_valid && (m_row > gi);
      wire [GZ_W-1:0] g_re = m_data[gi*2*GZ_W+:GZ_W];
      wire [GZ_W-1:0] g_im = m_data[gi*2*GZ_W+GZ_W+:GZ_W];

      dl_ram_1r1w #(
          .WIDTH(U_WORD_W),
          .DEPTH(DEPTH)
      ) u_u_ram (
          .clk(clk),
          .wr_en(m_here || (u_write && (res_col == gi))),
          .wr_addr(m_here ? m_word[AW-1:0] : u_word[AW-1:0]),
          .wr_data(m_here ? {wide_g(g_im), wide_g(g_re)} : {res_im, res_re}),
          .rd_en(issue),
          .rd_addr(u_rd_word[AW-1:0]),
          .rd_data(u_rd_data[gi*U_WORD_W+:U_WORD_W])
      );

      dl_ram_1r1w #(
          .WIDTH(L_WORD_W),
          .DEPTH(DEPTH)
      ) u_l_ram (
          .clk(clk),
          .wr_en(lq_valid && (lq_col == gi)),
          .wr_addr(l_word[AW-1:0]),
          .wr_data({lq_im, lq_re}),
          .rd_en(issue),
          .rd_addr(l_rd_word[AW-1:0]),
          .rd_data(l_rd_data[gi*L_WORD_W+:L_WORD_W])
      );
    end
  endgenerate

  assign u_rd_data[(N-1)*U_WORD_W+:U_WORD_W] = {U_WORD_W{1'b0}};
  assign l_rd_data[(N-1)*L_WORD_W+:L_WORD_W] = {L_WORD_W{1'b0}};

  // W rows arrive in column order, so the even entry waits for its partner
  reg [L_WORD_W-1:0] w_even_reg;
  wire w_result = res_valid && !res_is_u;
  wire w_row_end = {1'b0, res_col} == {1'b0, res_row} - 1'b1;
  wire w_word_write = w_result && (res_col[0] || w_row_end);
  wire [L_WORD_W-1:0] w_entry = {res_im[L_W-1:0], res_re[L_W-1:0]};
  wire [W_WORD_W-1:0] w_word_data = res_col[0] ? {w_entry, w_even_reg} : {{L_WORD_W{1'b0}}, w_entry};
  wire [WORD_W-1:0] res_word = res_col[IDX_W-1:1];

  always @(posedge clk) begin
    if (w_result && !res_col[0]) begin
      w_even_reg <= w_entry;
    end
  end

  // A reads the set of the block before, the factorization its own
  reg a_busy_reg;
  reg a_set_reg;
  reg [IDX_W-1:0] a_row_reg;
  reg [WORD_W-1:0] a_step_reg;
  reg [IDX_W:0] a_count_reg;
  reg [WORD_W-1:0] a_last_word_reg;
  wire a_issue = a_busy_reg && !a_hold;
  // Words wrap within those that hold used columns
  wire [WORD_W:0] a_word_sum = {1'b0, a_row_reg[IDX_W-1:1]} + {1'b0, a_step_reg};
  wire [WORD_W-1:0] a_word_wrap = a_word_sum[WORD_W-1:0] - a_last_word_reg - 1'b1;
  wire [WORD_W-1:0] a_word = (a_word_sum > {1'b0, a_last_word_reg}) ? a_word_wrap : a_word_sum[WORD_W-1:0];

  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_w_set
      wire a_here = a_busy_reg && (a_set_reg == gi);
      wire w_here = w_set_reg == gi;
      genvar gj;

      assign w_rd_data[gi*N*W_WORD_W+:W_WORD_W] = {W_WORD_W{1'b0}};

      for (gj = 1; gj < N; gj = gj + 1) begin : g_row
        localparam DEPTH = ((gj + 1) / 2 < 2) ? 2 : (gj + 1) / 2;
        localparam AW = $clog2(DEPTH);
        wire [WORD_W-1:0] rd_word = a_here ? a_word : minor_word;

        dl_ram_1r1w #(
            .WIDTH(W_WORD_W),
            .DEPTH(DEPTH)
        ) u_w_ram (
            .clk(clk),
            .wr_en(w_here && w_word_write && (res_row == gj)),
            .wr_addr(res_word[AW-1:0]),
            .wr_data(w_word_data),
            .rd_en(a_here ? a_issue : w_here && issue),
            .rd_addr(rd_word[AW-1:0]),
            .rd_data(w_rd_data[(gi*N+gj)*W_WORD_W+:W_WORD_W])
        );
      end
    end
  endgenerate

  // Operand stage, on the RAM words read at issue
  reg op_valid_reg;
  reg [PHASE_W-1:0] op_phase_reg;
  reg [IDX_W-1:0] op_row_reg;
  reg [IDX_W-1:0] op_col_reg;
  reg op_conj_reg;
  reg [N-1:0] op_mask_reg;
  reg [N-1:0] op_one_reg;
  reg op_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= issue;
    end
    op_phase_reg <= phase_reg;
    op_conj_reg  <= phase_reg == PH_U;
    op_half_reg  <= minor_reg[0];
    // U(i, j): row i of U with row j of L. W(j, k): row j of L with column k of W.
    if (phase_reg == PH_U) begin
      op_row_reg  <= minor_reg;
      op_col_reg  <= major_reg;
      op_mask_reg <= below(major);
      op_one_reg  <= {N{1'b0}};
    end else begin
      op_row_reg  <= major_reg;
      op_col_reg  <= minor_reg;
      op_mask_reg <= between(minor + 1'b1, major);
      op_one_reg  <= {{(N - 1) {1'b0}}, 1'b1} << minor_reg;
    end
  end

  wire op_u = op_phase_reg == PH_U;
  wire [N*W_WORD_W-1:0] w_own = w_rd_data[w_set_reg*N*W_WORD_W+:N*W_WORD_W];
  wire [N*OP_A_W-1:0] op_a_re;
  wire [N*OP_A_W-1:0] op_a_im;
  wire [N*OP_B_W-1:0] op_b_re;
  wire [N*OP_B_W-1:0] op_b_im;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_operand
      wire [U_W-1:0] u_re = u_rd_data[gi*U_WORD_W+:U_W];
      wire [U_W-1:0] u_im = u_rd_data[gi*U_WORD_W+U_W+:U_W];
      wire [L_W-1:0] l_re = l_rd_data[gi*L_WORD_W+:L_W];
      wire [L_W-1:0] l_im = l_rd_data[gi*L_WORD_W+L_W+:L_W];
      wire [L_WORD_W-1:0] w_pick = op_half_reg ? w_own[gi*W_WORD_W+L_WORD_W+:L_WORD_W] : w_own[gi*W_WORD_W+:L_WORD_W];
      wire mask = op_mask_reg[gi];

      // The W lane at column k multiplies L_jk by W_kk = 1
      assign op_a_re[gi*OP_A_W+:OP_A_W] = !(mask || op_one_reg[gi]) ? {OP_A_W{1'b0}} : op_u ? u_re : wide_l(l_re);
      assign op_a_im[gi*OP_A_W+:OP_A_W] = !(mask || op_one_reg[gi]) ? {OP_A_W{1'b0}} : op_u ? u_im : wide_l(l_im);
      assign op_b_re[gi*OP_B_W+:OP_B_W] = op_one_reg[gi] ? W_ONE : !mask ? {OP_B_W{1'b0}} : op_u ? l_re :
          w_pick[L_W-1:0];
      assign op_b_im[gi*OP_B_W+:OP_B_W] = (op_one_reg[gi] || !mask) ? {OP_B_W{1'b0}} : op_u ? l_im :
          w_pick[L_WORD_W-1:L_W];
    end
  endgenerate

  // M_ij below the diagonal comes from U RAM j in the same read
  wire [U_WORD_W-1:0] op_m_word = u_rd_data[op_col_reg*U_WORD_W+:U_WORD_W];
  wire [  2*GZ_W-1:0] op_m = {op_m_word[U_W+:GZ_W], op_m_word[GZ_W-1:0]};

  // Products and lane sums (a*conj(b) for U, a*b for W). The lane takes L or
  // W as its left operand, so its conj(a)*b is the a*conj(b) wanted here.
  wire [N*LANE_W-1:0] lane_re;
  wire [N*LANE_W-1:0] lane_im;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lane
      dl_mf_mac #(
          .A_W  (OP_B_W),
          .B_W  (OP_A_W),
          .SUM_W(LANE_W)
      ) u_lane (
          .clk(clk),
          .conj(op_conj_reg),
          .a_re(op_b_re[gi*OP_B_W+:OP_B_W]),
          .a_im(op_b_im[gi*OP_B_W+:OP_B_W]),
          .b_re(op_a_re[gi*OP_A_W+:OP_A_W]),
          .b_im(op_a_im[gi*OP_A_W+:OP_A_W]),
          .out_re(lane_re[gi*LANE_W+:LANE_W]),
          .out_im(lane_im[gi*LANE_W+:LANE_W])
      );
    end
  endgenerate

  reg prod_valid_reg;
  reg [PHASE_W-1:0] prod_phase_reg;
  reg [IDX_W-1:0] prod_row_reg;
  reg [IDX_W-1:0] prod_col_reg;
  reg [2*GZ_W-1:0] prod_m_reg;
  reg lane_valid_reg;
  reg [PHASE_W-1:0] lane_phase_reg;
  reg [IDX_W-1:0] lane_row_reg;
  reg [IDX_W-1:0] lane_col_reg;
  reg [2*GZ_W-1:0] lane_m_reg;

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
    prod_m_reg     <= op_m;
    lane_phase_reg <= prod_phase_reg;
    lane_row_reg   <= prod_row_reg;
    lane_col_reg   <= prod_col_reg;
    lane_m_reg     <= prod_m_reg;
  end

  // U and W: sum, round and saturate
  wire res_drop;
  wire [N*GZ_W-1:0] m_diag;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_m_diag
      assign m_diag[gi*GZ_W+:GZ_W] = m_diag_reg[gi];
    end
  endgenerate

  dl_chan_dotsum #(
      .N_LAYERS(N_LAYERS),
      .LANE_W  (LANE_W)
  ) u_dotsum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(lane_valid_reg),
      .in_is_u(lane_phase_reg == PH_U),
      .in_row(lane_row_reg),
      .in_col(lane_col_reg),
      .in_m(lane_m_reg),
      .in_re(lane_re),
      .in_im(lane_im),
      .m_diag(m_diag),
      .lambda(lambda),
      .res_valid(res_valid),
      .res_is_u(res_is_u),
      .res_row(res_row),
      .res_col(res_col),
      .res_re(res_re),
      .res_im(res_im),
      .res_drop(res_drop)
  );

  wire pivot_out = res_valid && res_is_u && (res_row == res_col);

  assign rcp_req_valid = pivot_out;
  assign rcp_req_x = {{(RCP_IN_W - U_W) {res_re[U_W-1]}}, res_re};
  assign rcp_req_index = res_col;

  // U entries below the diagonal wait here for their pivot
  reg [IDX_W-1:0] queue_wr_reg;
  reg [IDX_W-1:0] queue_rd_reg;
  reg [IDX_W:0] queue_count_reg;
  wire [U_WORD_W-1:0] queue_data;
  wire queue_push = res_valid && res_is_u && (res_row != res_col);

  // L columns, one row per cycle once the pivot is known
  reg [IDX_W-1:0] lcol_reg;
  reg [IDX_W-1:0] lrow_reg;
  reg lcol_active_reg;

  wire [IDX_W:0] lrow = {1'b0, lrow_reg};
  wire l_go = busy_reg && lcol_active_reg && pivot_valid_reg[lcol_reg] && (queue_count_reg != {(IDX_W + 1) {1'b0}});
  wire l_last_row = lrow == count - 1'b1;
  wire l_last_col = {1'b0, lcol_reg} + TWO >= count;

  dl_ram_1r1w #(
      .WIDTH(U_WORD_W),
      .DEPTH(N)
  ) u_queue (
      .clk(clk),
      .wr_en(queue_push),
      .wr_addr(queue_wr_reg),
      .wr_data({res_im, res_re}),
      .rd_en(l_go),
      .rd_addr(queue_rd_reg),
      .rd_data(queue_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg <= {IDX_W{1'b0}};
      queue_rd_reg <= {IDX_W{1'b0}};
      queue_count_reg <= {(IDX_W + 1) {1'b0}};
    end else if (start) begin
      queue_wr_reg <= {IDX_W{1'b0}};
      queue_rd_reg <= {IDX_W{1'b0}};
      queue_count_reg <= {(IDX_W + 1) {1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr_reg <= queue_wr_reg + 1'b1;
      end
      if (l_go) begin
        queue_rd_reg <= queue_rd_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + queue_push - l_go;
    end
  end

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

  reg scale_valid_reg;
  reg [IDX_W-1:0] scale_row_reg;
  reg [IDX_W-1:0] scale_col_reg;
  reg [M_W-1:0] scale_m_reg;
  reg [E_W-1:0] scale_e_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg <= l_go;
    end
    scale_row_reg <= lrow_reg;
    scale_col_reg <= lcol_reg;
    scale_m_reg   <= pivot_m_reg[lcol_reg];
    scale_e_reg   <= pivot_e_reg[lcol_reg];
  end

  dl_chan_lscale #(
      .N_LAYERS(N_LAYERS),
      .U_W(U_W),
      .L_W(L_W)
  ) u_lscale (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scale_valid_reg),
      .in_row(scale_row_reg),
      .in_col(scale_col_reg),
      .in_u_re(queue_data[U_W-1:0]),
      .in_u_im(queue_data[U_WORD_W-1:U_W]),
      .in_m(scale_m_reg),
      .in_e(scale_e_reg),
      .out_valid(lq_valid),
      .out_row(lq_row),
      .out_col(lq_col),
      .out_re(lq_re),
      .out_im(lq_im)
  );

  // Bookkeeping
  integer r;
  wire factor_end = (pivot_valid_reg == below(count)) && (w_rows_reg == count - 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < N; r = r + 1) begin
        u_valid_reg[r] <= {N{1'b0}};
        l_valid_reg[r] <= {N{1'b0}};
        w_valid_reg[r] <= {W_WORDS{1'b0}};
      end
      m_loaded_reg <= {N{1'b0}};
      pivot_valid_reg <= {N{1'b0}};
      dropped_reg <= {N{1'b0}};
      min_e_reg <= {E_W{1'b1}};
      max_e_reg <= {E_W{1'b0}};
      kept_any_reg <= 1'b0;
      w_rows_reg <= {(IDX_W + 1) {1'b0}};
      w_set_reg <= 1'b0;
      busy_reg <= 1'b0;
      factored_reg <= 1'b0;
      layers_reg <= {`DL_LAYERS_W{1'b0}};
    end else if (start) begin
      for (r = 0; r < N; r = r + 1) begin
        u_valid_reg[r] <= {N{1'b0}};
        l_valid_reg[r] <= {N{1'b0}};
        w_valid_reg[r] <= {W_WORDS{1'b0}};
      end
      m_loaded_reg <= {N{1'b0}};
      pivot_valid_reg <= {N{1'b0}};
      dropped_reg <= {N{1'b0}};
      min_e_reg <= {E_W{1'b1}};
      max_e_reg <= {E_W{1'b0}};
      kept_any_reg <= 1'b0;
      w_rows_reg <= {(IDX_W + 1) {1'b0}};
      w_set_reg <= !w_set_reg;
      busy_reg <= 1'b1;
      factored_reg <= 1'b0;
      layers_reg <= layers;
    end else begin
      if (m_valid) begin
        m_loaded_reg[m_row]   <= 1'b1;
        u_valid_reg[m_row][0] <= 1'b1;
      end
      if (u_write) begin
        u_valid_reg[res_row][res_col] <= 1'b1;
      end
      if (pivot_out) begin
        dropped_reg[res_col] <= res_drop;
      end
      if (w_word_write) begin
        w_valid_reg[res_row][res_word] <= 1'b1;
      end
      if (w_result && w_row_end) begin
        w_rows_reg <= w_rows_reg + 1'b1;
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
      if (busy_reg && factor_end) begin
        busy_reg <= 1'b0;
        factored_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (m_valid) begin
      m_diag_reg[m_row] <= m_data[m_row*2*GZ_W+:GZ_W];
    end
    if (rcp_valid) begin
      pivot_m_reg[rcp_index] <= dropped_reg[rcp_index] ? {M_W{1'b0}} : rcp_m;
      pivot_e_reg[rcp_index] <= dropped_reg[rcp_index] ? {E_W{1'b0}} : rcp_e;
    end
  end

  wire [FRAC_W-1:0] span_limit = {1'b0, min_e_reg} + A_SPAN;
  wire [FRAC_W-1:0] frac = !kept_any_reg ? {FRAC_W{1'b0}} :
      ({1'b0, max_e_reg} < span_limit) ? {1'b0, max_e_reg} + FRAC_HEAD : span_limit + FRAC_HEAD;

  assign factored = factored_reg;
  assign dropped  = dropped_reg;
  assign a_frac   = frac;

  // A, row l from columns l and m = 2w, 2w + 1 of W, starting at the word
  // that holds column l. A row of an unused layer is zero and takes one
  // cycle. The pivots are copied, because the next block writes its own
  // once it starts.
  reg [N*M_W-1:0] a_scale_reg;
  reg [N*SHIFT_W-1:0] a_shift_reg;
  reg [N-1:0] a_keep_reg;
  wire [N-1:0] kept = below(count) & ~dropped_reg;
  wire [IDX_W-1:0] last_column = count[IDX_W-1:0] - 1'b1;
  wire a_row_used = {1'b0, a_row_reg} < a_count_reg;
  wire a_row_end = !a_row_used || (a_step_reg == a_last_word_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      a_busy_reg <= 1'b0;
      a_set_reg  <= 1'b0;
      a_row_reg  <= {IDX_W{1'b0}};
      a_step_reg <= {WORD_W{1'b0}};
    end else if (a_start) begin
      a_busy_reg <= 1'b1;
      a_set_reg  <= w_set_reg;
      a_row_reg  <= {IDX_W{1'b0}};
      a_step_reg <= {WORD_W{1'b0}};
    end else if (a_issue) begin
      a_step_reg <= a_row_end ? {WORD_W{1'b0}} : a_step_reg + 1'b1;
      if (a_row_end) begin
        a_row_reg <= a_row_reg + 1'b1;
        if (a_row_reg == LAST_ROW) begin
          a_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (a_start) begin
      a_count_reg <= count;
      a_last_word_reg <= last_column[IDX_W-1:1];
      a_keep_reg <= kept;
      for (t = 0; t < N; t = t + 1) begin
        a_scale_reg[t*M_W+:M_W] <= pivot_m_reg[t];
        a_shift_reg[t*SHIFT_W+:SHIFT_W] <= TERM_SHIFT + {1'b0, pivot_e_reg[t]} - frac;
      end
    end
  end

  dl_chan_ainv #(
      .N_LAYERS(N_LAYERS),
      .L_W(L_W),
      .A_W(A_W)
  ) u_ainv (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(a_issue),
      .in_row(a_row_reg),
      .in_word(a_word),
      .in_first(a_step_reg == {WORD_W{1'b0}}),
      .in_last(a_row_end),
      .w_data(w_rd_data[a_set_reg*N*W_WORD_W+:N*W_WORD_W]),
      .keep(a_keep_reg),
      .scale(a_scale_reg),
      .shift(a_shift_reg),
      .out_valid(a_valid),
      .out_row(a_row),
      .out_data(a_data)
  );

endmodule
