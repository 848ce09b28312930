// LDL^H factorization and inverse of dl_chan
//
// We factor M = G + diag(Lambda) column by column into the unnormalized
// columns U and the unit triangle L, invert the triangle into W and scale W
// by the pivot reciprocals into V = D^-1 W. Every element of U and W is one
// dot product on group 0 of the dl_chan MAC array, issued in a fixed order
// and held back by valid bits until its operands are written. U and L sit in
// one small RAM per column and W and V in one RAM per row, so each operand
// vector is one word from every RAM. A is formed afterwards from W and V on
// the same array, and W and V come in two sets, so the next block is factored
// while A of this one streams out.
`include "dl_defs.vh"

module dl_chan_ldl #(
    parameter N_LAYERS = 16,
    parameter TAG_W = 57,
    parameter SUM_W = 64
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

    // Dot products on group 0 of the MAC array
    output wire op_req,
    output wire [`DL_CHAN_SPAN_W-1:0] op_span,
    output wire op_conj,
    output wire [N_LAYERS*`DL_CHAN_L_W-1:0] op_a_re,
    output wire [N_LAYERS*`DL_CHAN_L_W-1:0] op_a_im,
    output wire [N_LAYERS*`DL_CHAN_U_W-1:0] op_b_re,
    output wire [N_LAYERS*`DL_CHAN_U_W-1:0] op_b_im,
    output wire [TAG_W-1:0] op_tag,

    // A entries on the MAC array
    input wire a_start,
    input wire a_hold,
    output wire a_busy,
    output wire a_two,
    input wire a_grant,
    input wire a_grant_two,
    output wire [2*N_LAYERS*`DL_CHAN_L_W-1:0] a_op_a_re,
    output wire [2*N_LAYERS*`DL_CHAN_L_W-1:0] a_op_a_im,
    output wire [2*N_LAYERS*`DL_CHAN_U_W-1:0] a_op_b_re,
    output wire [2*N_LAYERS*`DL_CHAN_U_W-1:0] a_op_b_im,
    output wire [2*`DL_CHAN_SPAN_W-1:0] a_span,
    output wire [2*TAG_W-1:0] a_op_tag,
    output wire [N_LAYERS*`DL_CHAN_SHIFT_W-1:0] a_shift,
    output wire a_valid,
    output wire [$clog2(N_LAYERS)-1:0] a_row,
    output wire [N_LAYERS*2*`DL_CHAN_A_W-1:0] a_data,

    // Results of the array, one slot per half, registered here
    input wire [`DL_CHAN_SLOTS-1:0] back_op_valid,
    input wire [`DL_CHAN_SLOTS-1:0] back_a_valid,
    input wire [`DL_CHAN_SLOTS*TAG_W-1:0] back_tag,
    input wire [`DL_CHAN_SLOTS*SUM_W-1:0] back_re,
    input wire [`DL_CHAN_SLOTS*SUM_W-1:0] back_im
);

  localparam A_SPAN = `DL_CHAN_A_SPAN;
  localparam L_FRAC = `DL_CHAN_L_FRAC;
  localparam FRAC_W = `DL_CHAN_FRAC_W;
  localparam RCP_IN_W = `DL_CHAN_RCP_IN_W;
  // f = 2 + min(max e, min e + 20)
  localparam [FRAC_W-1:0] FRAC_HEAD = 2;
  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam GZ_W = `DL_GZ_W;
  localparam U_W = `DL_CHAN_U_W;
  localparam L_W = `DL_CHAN_L_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  // W and V rows are kept as words of two entries, columns 2w and 2w + 1
  localparam W_WORDS = N / 2;
  localparam WORD_W = (W_WORDS > 1) ? $clog2(W_WORDS) : 1;
  localparam U_WORD_W = 2 * U_W;
  localparam L_WORD_W = 2 * L_W;
  localparam W_WORD_W = 4 * L_W;
  localparam V_WORD_W = 4 * U_W;
  localparam OP_TAG_W = 1 + 2 * IDX_W + 2 * GZ_W;
  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PH_U = 2'd0, PH_W = 2'd1, PH_IDLE = 2'd2;
  localparam [L_W-1:0] W_ONE = 1 << L_FRAC;
  localparam SLOTS = `DL_CHAN_SLOTS;

  genvar gi;

  // Array results and the regularizer, registered at the edge
  reg [SLOTS-1:0] back_op_valid_reg;
  reg [SLOTS-1:0] back_a_valid_reg;
  reg [SLOTS*TAG_W-1:0] back_tag_reg;
  reg [SLOTS*SUM_W-1:0] back_re_reg;
  reg [SLOTS*SUM_W-1:0] back_im_reg;
  reg [N*`DL_CHAN_LAMBDA_W-1:0] lambda_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      back_op_valid_reg <= {SLOTS{1'b0}};
      back_a_valid_reg  <= {SLOTS{1'b0}};
    end else begin
      back_op_valid_reg <= back_op_valid;
      back_a_valid_reg  <= back_a_valid;
    end
    back_tag_reg <= back_tag;
    back_re_reg  <= back_re;
    back_im_reg  <= back_im;
    if (start) begin
      lambda_reg <= lambda;
    end
  end

  // The factorization's results come back in the slots of group 0
  wire op_res_valid = |back_op_valid_reg;
  wire [TAG_W-1:0] op_res_tag = back_op_valid_reg[0] ? back_tag_reg[TAG_W-1:0] : back_tag_reg[2*TAG_W-1:TAG_W];
  wire [SUM_W-1:0] op_res_re = back_op_valid_reg[0] ? back_re_reg[SUM_W-1:0] : back_re_reg[2*SUM_W-1:SUM_W];
  wire [SUM_W-1:0] op_res_im = back_op_valid_reg[0] ? back_im_reg[SUM_W-1:0] : back_im_reg[2*SUM_W-1:SUM_W];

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
  reg [IDX_W:0] v_rows_reg;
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

  function automatic [U_W-1:0] wide_l;
    input [L_W-1:0] value;
    begin
      wide_l = {{(U_W - L_W) {value[L_W-1]}}, value};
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

  // The factorization always has group 0 of the array, so an issue is never refused
  wire issue = busy_reg && issue_ok;

  assign op_req = issue;

  // Halves of the array a product occupies. U(i, j) has terms k < j and
  // W(j, h) terms h to j - 1, each at the lane of its k.
  localparam [IDX_W:0] HALF = N_LAYERS / 2;
  wire early = major <= HALF;
  wire late = minor >= HALF;

  assign op_span = early ? `DL_CHAN_SPAN_LOW : ((phase_reg == PH_W) && late) ? `DL_CHAN_SPAN_HIGH :
      `DL_CHAN_SPAN_FULL;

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
      if (phase_reg == PH_U) begin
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
      end else begin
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
    end
  end

  // Factor RAMs
  //
  // U RAM k holds column k of U below the diagonal, row i at word i - k - 1,
  // and starts out with the same entries of M. L RAM k holds column k of L
  // the same way. The diagonals of U are never read back, and those of L and
  // W are one.
  wire [N*U_WORD_W-1:0] u_rd_data;
  wire [N*L_WORD_W-1:0] l_rd_data;
  wire [N*W_WORD_W-1:0] w_rd_data;

  wire res_valid;
  wire res_is_u;
  wire [IDX_W-1:0] res_row;
  wire [IDX_W-1:0] res_col;
  wire [U_W-1:0] res_re;
  wire [U_W-1:0] res_im;
  wire scaled_valid;
  wire scaled_v;
  wire [IDX_W-1:0] scaled_row;
  wire [IDX_W-1:0] scaled_col;
  wire [U_W-1:0] scaled_re;
  wire [U_W-1:0] scaled_im;
  wire l_write = scaled_valid && !scaled_v;

  // Column 0 of U equals M, which is already in place
  wire u_write = res_valid && res_is_u && (res_row != res_col) && (res_col != {IDX_W{1'b0}});

  generate
    for (gi = 0; gi < N - 1; gi = gi + 1) begin : g_ul_ram
      localparam DEPTH = (N - 1 - gi < 2) ? 2 : N - 1 - gi;
      localparam AW = $clog2(DEPTH);
      wire [IDX_W-1:0] m_word = m_row - gi - 1;
      wire [IDX_W-1:0] u_word = res_row - gi - 1;
      wire [IDX_W-1:0] u_rd_word = minor_reg - gi - 1;
      wire [IDX_W-1:0] l_word = scaled_row - gi - 1;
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
          .wr_en(l_write && (scaled_col == gi)),
          .wr_addr(l_word[AW-1:0]),
          .wr_data({scaled_im[L_W-1:0], scaled_re[L_W-1:0]}),
          .rd_en(issue),
          .rd_addr(l_rd_word[AW-1:0]),
          .rd_data(l_rd_data[gi*L_WORD_W+:L_WORD_W])
      );
    end
  endgenerate

  assign u_rd_data[(N-1)*U_WORD_W+:U_WORD_W] = {U_WORD_W{1'b0}};
  assign l_rd_data[(N-1)*L_WORD_W+:L_WORD_W] = {L_WORD_W{1'b0}};

  // W and V rows arrive in column order, so an even entry waits for its partner
  reg [L_WORD_W-1:0] w_even_reg;
  reg [U_WORD_W-1:0] v_even_reg;
  wire w_result = res_valid && !res_is_u;
  wire w_row_end = {1'b0, res_col} == {1'b0, res_row} - 1'b1;
  wire w_word_write = w_result && (res_col[0] || w_row_end);
  wire [L_WORD_W-1:0] w_entry = {res_im[L_W-1:0], res_re[L_W-1:0]};
  wire [W_WORD_W-1:0] w_word_data = res_col[0] ? {w_entry, w_even_reg} : {{L_WORD_W{1'b0}}, w_entry};
  wire [WORD_W-1:0] res_word = res_col[IDX_W-1:1];
  wire v_write = scaled_valid && scaled_v;
  wire v_row_end = {1'b0, scaled_col} == {1'b0, scaled_row} - 1'b1;
  wire v_word_write = v_write && (scaled_col[0] || v_row_end);
  wire [U_WORD_W-1:0] v_entry = {scaled_im, scaled_re};
  wire [V_WORD_W-1:0] v_word_data = scaled_col[0] ? {v_entry, v_even_reg} : {{U_WORD_W{1'b0}}, v_entry};

  always @(posedge clk) begin
    if (w_result && !res_col[0]) begin
      w_even_reg <= w_entry;
    end
    if (v_write && !scaled_col[0]) begin
      v_even_reg <= v_entry;
    end
  end

  wire a_set;
  wire a_rd_en;
  wire [WORD_W-1:0] a_rd_word;
  wire [N*W_WORD_W-1:0] a_w_data;
  wire [N*V_WORD_W-1:0] a_v_data;

  dl_chan_wstore #(
      .N_LAYERS(N_LAYERS)
  ) u_wstore (
      .clk(clk),
      .w_set(w_set_reg),
      .w_wr_en(w_word_write),
      .w_wr_row(res_row),
      .w_wr_word(res_word),
      .w_wr_data(w_word_data),
      .v_wr_en(v_word_write),
      .v_wr_row(scaled_row),
      .v_wr_word(scaled_col[IDX_W-1:1]),
      .v_wr_data(v_word_data),
      .f_rd_en(issue),
      .f_rd_word(minor_word),
      .f_w_data(w_rd_data),
      .a_set(a_set),
      .a_rd_en(a_rd_en),
      .a_rd_word(a_rd_word),
      .a_w_data(a_w_data),
      .a_v_data(a_v_data)
  );

  // Operand stage, on the RAM words read at issue
  reg op_u_reg;
  reg [IDX_W-1:0] op_row_reg;
  reg [IDX_W-1:0] op_col_reg;
  reg [N-1:0] op_mask_reg;
  reg [N-1:0] op_one_reg;
  reg op_half_reg;

  always @(posedge clk) begin
    op_u_reg <= phase_reg == PH_U;
    op_half_reg <= minor_reg[0];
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

  // The lane takes L as its left operand a, and U or W as b. Its conj(a) * b
  // is the U_ik conj(L_jk) of a U entry, and a * b the L_jk W_kh of a W entry.
  // The W lane at column k multiplies L_jk by W_kk = 1.
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_operand
      wire [U_W-1:0] u_re = u_rd_data[gi*U_WORD_W+:U_W];
      wire [U_W-1:0] u_im = u_rd_data[gi*U_WORD_W+U_W+:U_W];
      wire [L_W-1:0] l_re = l_rd_data[gi*L_WORD_W+:L_W];
      wire [L_W-1:0] l_im = l_rd_data[gi*L_WORD_W+L_W+:L_W];
      wire [L_WORD_W-1:0] w_pick = op_half_reg ? w_rd_data[gi*W_WORD_W+L_WORD_W+:L_WORD_W] :
          w_rd_data[gi*W_WORD_W+:L_WORD_W];
      wire mask = op_mask_reg[gi];
      wire one = op_one_reg[gi];

      assign op_a_re[gi*L_W+:L_W] = (mask || one) ? l_re : {L_W{1'b0}};
      assign op_a_im[gi*L_W+:L_W] = (mask || one) ? l_im : {L_W{1'b0}};
      assign op_b_re[gi*U_W+:U_W] = one ? wide_l(W_ONE) : !mask ? {U_W{1'b0}} : op_u_reg ? u_re : wide_l(
          w_pick[L_W-1:0]
      );
      assign op_b_im[gi*U_W+:U_W] = (one || !mask) ? {U_W{1'b0}} : op_u_reg ? u_im : wide_l(
          w_pick[L_WORD_W-1:L_W]
      );
    end
  endgenerate

  // M_ij below the diagonal comes from U RAM j in the same read
  wire [U_WORD_W-1:0] op_m_word = u_rd_data[op_col_reg*U_WORD_W+:U_WORD_W];
  wire [2*GZ_W-1:0] op_m = {op_m_word[U_W+:GZ_W], op_m_word[GZ_W-1:0]};

  assign op_conj = op_u_reg;
  assign op_tag  = {{(TAG_W - OP_TAG_W) {1'b0}}, op_m, op_u_reg, op_row_reg, op_col_reg};

  // U and W: round and saturate
  wire res_drop;
  wire [N*GZ_W-1:0] m_diag;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_m_diag
      assign m_diag[gi*GZ_W+:GZ_W] = m_diag_reg[gi];
    end
  endgenerate

  dl_chan_dotsum #(
      .N_LAYERS(N_LAYERS),
      .SUM_W(SUM_W)
  ) u_dotsum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(op_res_valid),
      .in_is_u(op_res_tag[2*IDX_W]),
      .in_row(op_res_tag[2*IDX_W-1:IDX_W]),
      .in_col(op_res_tag[IDX_W-1:0]),
      .in_m(op_res_tag[OP_TAG_W-1:2*IDX_W+1]),
      .in_re(op_res_re),
      .in_im(op_res_im),
      .m_diag(m_diag),
      .lambda(lambda_reg),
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

  // Pivot scaling of the U and W entries into L and V
  wire [N*M_W-1:0] pivot_m_flat;
  wire [N*E_W-1:0] pivot_e_flat;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_pivot
      assign pivot_m_flat[gi*M_W+:M_W] = pivot_m_reg[gi];
      assign pivot_e_flat[gi*E_W+:E_W] = pivot_e_reg[gi];
    end
  endgenerate

  dl_chan_scaler #(
      .N_LAYERS(N_LAYERS)
  ) u_scaler (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .layers(layers),
      .count(count),
      .busy(busy_reg),
      .in_valid(res_valid),
      .in_is_u(res_is_u),
      .in_row(res_row),
      .in_col(res_col),
      .in_re(res_re),
      .in_im(res_im),
      .pivot_valid(pivot_valid_reg),
      .pivot_m(pivot_m_flat),
      .pivot_e(pivot_e_flat),
      .out_valid(scaled_valid),
      .out_v(scaled_v),
      .out_row(scaled_row),
      .out_col(scaled_col),
      .out_re(scaled_re),
      .out_im(scaled_im)
  );

  // Bookkeeping
  integer r;
  wire factor_end = (pivot_valid_reg == below(count)) && (w_rows_reg == count - 1'b1) &&
      (v_rows_reg == count - 1'b1);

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
      v_rows_reg <= {(IDX_W + 1) {1'b0}};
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
      v_rows_reg <= {(IDX_W + 1) {1'b0}};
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
      if (v_write && v_row_end) begin
        v_rows_reg <= v_rows_reg + 1'b1;
      end
      if (l_write) begin
        l_valid_reg[scaled_row][scaled_col] <= 1'b1;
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

  // The result stage takes f once the block is factored, by which time every
  // pivot has been back for a cycle
  reg [FRAC_W-1:0] a_frac_reg;

  always @(posedge clk) begin
    a_frac_reg <= frac;
  end

  assign factored = factored_reg;
  assign dropped  = dropped_reg;
  assign a_frac   = a_frac_reg;

  // A rows, from the W and V set of the block before

  dl_chan_ainv #(
      .N_LAYERS(N_LAYERS),
      .TAG_W(TAG_W),
      .SUM_W(SUM_W)
  ) u_ainv (
      .clk(clk),
      .rst_n(rst_n),
      .start(a_start),
      .w_set(w_set_reg),
      .count(count),
      .keep(below(count) & ~dropped_reg),
      .pivot_m(pivot_m_flat),
      .pivot_e(pivot_e_flat),
      .frac(frac),
      .hold(a_hold),
      .a_set(a_set),
      .rd_en(a_rd_en),
      .rd_word(a_rd_word),
      .w_data(a_w_data),
      .v_data(a_v_data),
      .busy(a_busy),
      .two(a_two),
      .span(a_span),
      .grant(a_grant),
      .grant_two(a_grant_two),
      .op_a_re(a_op_a_re),
      .op_a_im(a_op_a_im),
      .op_b_re(a_op_b_re),
      .op_b_im(a_op_b_im),
      .op_tag(a_op_tag),
      .shift(a_shift),
      .res_valid(back_a_valid_reg),
      .res_tag(back_tag_reg),
      .res_re(back_re_reg),
      .res_im(back_im_reg),
      .out_valid(a_valid),
      .out_row(a_row),
      .out_data(a_data)
  );

endmodule
