// A = W^H V of dl_chan, one row at a time on the shared MAC array
//
// Row l forms its entries m >= l, each one dot product over the pivots k of
// conj(W_kl) V_km rounded per lane, from one word of W and of V per issue
// (columns 2w and 2w + 1) and the column l of both, which we keep for the rest
// of the row. The array takes both entries of a word in one cycle when it has
// two groups free, otherwise one. Every entry above the diagonal is also kept,
// conjugated, for the rows below, which take their entries left of the
// diagonal from there, so each entry of the upper triangle is formed once.
`include "dl_defs.vh"

module dl_chan_ainv #(
    parameter N_LAYERS = 16,
    parameter TAG_W = 57,
    parameter SUM_W = 64
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire w_set,
    input wire [$clog2(N_LAYERS):0] count,
    input wire [N_LAYERS-1:0] keep,
    input wire [N_LAYERS*`DL_RCP_W-1:0] pivot_m,
    input wire [N_LAYERS*`DL_RCP_E_W-1:0] pivot_e,
    input wire [`DL_CHAN_FRAC_W-1:0] frac,
    input wire hold,

    output wire a_set,
    output wire rd_en,
    output wire [$clog2(N_LAYERS/2)-1:0] rd_word,
    input wire [N_LAYERS*4*`DL_CHAN_L_W-1:0] w_data,
    input wire [N_LAYERS*4*`DL_CHAN_U_W-1:0] v_data,

    output wire busy,
    output wire two,
    output wire [2*`DL_CHAN_SPAN_W-1:0] span,
    input wire grant,
    input wire grant_two,
    output wire [2*N_LAYERS*`DL_CHAN_L_W-1:0] op_a_re,
    output wire [2*N_LAYERS*`DL_CHAN_L_W-1:0] op_a_im,
    output wire [2*N_LAYERS*`DL_CHAN_U_W-1:0] op_b_re,
    output wire [2*N_LAYERS*`DL_CHAN_U_W-1:0] op_b_im,
    output wire [2*TAG_W-1:0] op_tag,
    output wire [N_LAYERS*`DL_CHAN_SHIFT_W-1:0] shift,

    input wire [`DL_CHAN_SLOTS-1:0] res_valid,
    input wire [`DL_CHAN_SLOTS*TAG_W-1:0] res_tag,
    input wire [`DL_CHAN_SLOTS*SUM_W-1:0] res_re,
    input wire [`DL_CHAN_SLOTS*SUM_W-1:0] res_im,

    output wire out_valid,
    output wire [$clog2(N_LAYERS)-1:0] out_row,
    output wire [N_LAYERS*2*`DL_CHAN_A_W-1:0] out_data
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam WORD_W = $clog2(N_LAYERS / 2);
  localparam L_W = `DL_CHAN_L_W;
  localparam U_W = `DL_CHAN_U_W;
  localparam A_W = `DL_CHAN_A_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam SHIFT_W = `DL_CHAN_SHIFT_W;
  localparam V_SHIFT = `DL_CHAN_V_SHIFT;
  localparam W_ENTRY_W = 2 * L_W;
  localparam V_ENTRY_W = 2 * U_W;
  localparam ENTRY_TAG_W = 2 * IDX_W + 1;
  localparam SLOTS = `DL_CHAN_SLOTS;
  localparam [31:0] LAST_ROW_WORD = N_LAYERS - 1;
  localparam [IDX_W-1:0] LAST_ROW = LAST_ROW_WORD[IDX_W-1:0];
  // Terms are rounded by 2 * 18 - 9 + e_k - f
  localparam [SHIFT_W:0] TERM_SHIFT = 2 * `DL_CHAN_L_FRAC - V_SHIFT;
  // W_kk is one in Q7.18
  localparam [L_W-1:0] W_ONE = 1 << `DL_CHAN_L_FRAC;
  localparam [A_W-1:0] A_MAX = {1'b0, {(A_W - 1) {1'b1}}};

  integer t;
  genvar gi;
  genvar ge;

  // Block copies, because the next block overwrites the pivots once it starts
  reg busy_reg;
  reg set_reg;
  reg [IDX_W:0] count_reg;
  reg [WORD_W-1:0] last_word_reg;
  reg [N-1:0] keep_reg;
  reg [N*M_W-1:0] pivot_m_reg;
  reg [N*SHIFT_W-1:0] shift_reg;
  wire [IDX_W-1:0] last_column = count[IDX_W-1:0] - 1'b1;

  // The set is reset apart from the factorization's first one, so that no
  // stale set select takes the factorization's reads before the first A
  always @(posedge clk) begin
    if (!rst_n) begin
      set_reg <= 1'b0;
    end else if (start) begin
      set_reg <= w_set;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      count_reg <= count;
      last_word_reg <= last_column[IDX_W-1:1];
      keep_reg <= keep;
      pivot_m_reg <= pivot_m;
      for (t = 0; t < N; t = t + 1) begin
        shift_reg[t*SHIFT_W+:SHIFT_W] <= keep[t] ? TERM_SHIFT[SHIFT_W-1:0] + {1'b0, pivot_e[t*E_W+:E_W]} - frac :
            {SHIFT_W{1'b0}};
      end
    end
  end

  assign a_set = set_reg;
  assign shift = shift_reg;

  // Row sequence, from the word that holds column l to the last used word.
  // A row of an unused layer is one empty operation.
  reg [IDX_W-1:0] row_reg;
  reg [WORD_W-1:0] word_reg;
  reg half_reg;
  wire request = busy_reg && !hold;
  wire issue = request && grant;
  wire row_used = {1'b0, row_reg} < count_reg;
  wire [IDX_W:0] odd_column = {1'b0, word_reg, 1'b1};
  wire odd_used = odd_column < count_reg;
  wire word_end = half_reg || (grant_two && odd_used) || !odd_used || !row_used;
  wire row_end = !row_used || (word_reg == last_word_reg);
  wire [IDX_W-1:0] next_row = row_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      row_reg  <= {IDX_W{1'b0}};
      word_reg <= {WORD_W{1'b0}};
      half_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
      row_reg  <= {IDX_W{1'b0}};
      word_reg <= {WORD_W{1'b0}};
      half_reg <= 1'b0;
    end else if (issue) begin
      if (!word_end) begin
        half_reg <= 1'b1;
      end else if (!row_end) begin
        half_reg <= 1'b0;
        word_reg <= word_reg + 1'b1;
      end else begin
        row_reg  <= next_row;
        word_reg <= next_row[IDX_W-1:1];
        half_reg <= next_row[0];
        if (row_reg == LAST_ROW) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  assign busy = busy_reg;
  assign two = !half_reg && odd_used && row_used;

  // Entry m has terms k >= m, at the lane of k
  localparam [IDX_W:0] HALF = N_LAYERS / 2;
  wire first_high = ({1'b0, word_reg, half_reg} >= HALF) || !row_used;
  wire second_high = {1'b0, word_reg, 1'b1} >= HALF;

  assign span = {
    second_high ? `DL_CHAN_SPAN_HIGH : `DL_CHAN_SPAN_FULL,
    first_high ? `DL_CHAN_SPAN_HIGH : `DL_CHAN_SPAN_FULL
  };
  assign rd_en = issue;
  assign rd_word = word_reg;

  // Operand stage, on the words read at issue
  reg op_valid_reg;
  reg op_two_reg;
  reg op_load_reg;
  reg op_last_reg;
  reg [IDX_W-1:0] op_row_reg;
  reg [IDX_W-1:0] op_first_reg;
  reg [N*W_ENTRY_W-1:0] w_column_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= issue;
    end
    op_two_reg   <= grant_two;
    op_load_reg  <= {word_reg, half_reg} == row_reg;
    op_last_reg  <= word_end && row_end;
    op_row_reg   <= row_reg;
    op_first_reg <= {word_reg, half_reg};
  end

  wire [IDX_W-1:0] op_second = {op_first_reg[IDX_W-1:1], 1'b1};
  wire [N-1:0] row_from;

  function automatic [N-1:0] from;
    input [IDX_W-1:0] limit;
    integer b;
    begin
      for (b = 0; b < N; b = b + 1) begin
        from[b] = b >= limit;
      end
    end
  endfunction

  wire [N*W_ENTRY_W-1:0] w_own;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_column
      wire [W_ENTRY_W-1:0] w_even = w_data[gi*2*W_ENTRY_W+:W_ENTRY_W];
      wire [W_ENTRY_W-1:0] w_odd = w_data[gi*2*W_ENTRY_W+W_ENTRY_W+:W_ENTRY_W];

      assign w_own[gi*W_ENTRY_W+:W_ENTRY_W] = op_row_reg[0] ? w_odd : w_even;
    end
  endgenerate

  assign row_from = from (op_row_reg);

  always @(posedge clk) begin
    if (op_valid_reg && op_load_reg) begin
      w_column_reg <= w_own;
    end
  end

  wire [N*W_ENTRY_W-1:0] w_column = op_load_reg ? w_own : w_column_reg;

  // Entry operands, conj(W_kl) V_km
  generate
    for (ge = 0; ge < 2; ge = ge + 1) begin : g_entry
      wire [IDX_W-1:0] col = (ge == 0) ? op_first_reg : op_second;
      wire [N-1:0] col_from = from (col);
      wire entry_last = (ge == 1) || !op_two_reg ? op_last_reg : 1'b0;

      assign op_tag[ge*TAG_W+:TAG_W] = {
        {(TAG_W - ENTRY_TAG_W) {1'b0}}, entry_last, op_row_reg, col
      };

      for (gi = 0; gi < N; gi = gi + 1) begin : g_lane
        wire [V_ENTRY_W-1:0] v_word = col[0] ? v_data[gi*2*V_ENTRY_W+V_ENTRY_W+:V_ENTRY_W] :
            v_data[gi*2*V_ENTRY_W+:V_ENTRY_W];
        wire [V_ENTRY_W-1:0] v_one = {
          {U_W{1'b0}}, {(U_W - M_W - V_SHIFT) {1'b0}}, pivot_m_reg[gi*M_W+:M_W], {V_SHIFT{1'b0}}
        };
        wire [V_ENTRY_W-1:0] v_entry = (gi == col) ? v_one : v_word;
        wire [W_ENTRY_W-1:0] w_held = (gi == op_row_reg) ? {{L_W{1'b0}}, W_ONE} : w_column[gi*W_ENTRY_W+:W_ENTRY_W];
        // Terms k >= max(l, m) of kept pivots only
        wire term = keep_reg[gi] && row_from[gi] && col_from[gi];
        wire [W_ENTRY_W-1:0] a = term ? w_held : {W_ENTRY_W{1'b0}};
        wire [V_ENTRY_W-1:0] b = term ? v_entry : {V_ENTRY_W{1'b0}};

        assign op_a_re[(ge*N+gi)*L_W+:L_W] = a[L_W-1:0];
        assign op_a_im[(ge*N+gi)*L_W+:L_W] = a[W_ENTRY_W-1:L_W];
        assign op_b_re[(ge*N+gi)*U_W+:U_W] = b[U_W-1:0];
        assign op_b_im[(ge*N+gi)*U_W+:U_W] = b[V_ENTRY_W-1:U_W];
      end
    end
  endgenerate

  // Row assembly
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

  reg [N*2*A_W-1:0] row_data_reg;
  reg row_ready_reg;
  reg row_valid_reg;
  reg [IDX_W-1:0] row_ready_index_reg;
  reg [IDX_W-1:0] row_index_reg;
  reg [N*2*A_W-1:0] out_data_reg;
  wire [SLOTS-1:0] back_last;
  wire [SLOTS*IDX_W-1:0] back_row;
  wire [SLOTS*2*A_W-1:0] back_conj;
  wire [SLOTS*2*A_W-1:0] back_entry;
  wire [SLOTS*IDX_W-1:0] back_col;

  generate
    for (ge = 0; ge < SLOTS; ge = ge + 1) begin : g_back
      wire [ENTRY_TAG_W-1:0] tag = res_tag[ge*TAG_W+:ENTRY_TAG_W];
      wire [IDX_W-1:0] col = tag[IDX_W-1:0];
      wire [IDX_W-1:0] row = tag[2*IDX_W-1:IDX_W];
      wire [A_W-1:0] re = sat_a(res_re[ge*SUM_W+:SUM_W]);
      wire [A_W-1:0] im = sat_a(res_im[ge*SUM_W+:SUM_W]);
      // The diagonal is real
      wire [A_W-1:0] im_out = (col == row) ? {A_W{1'b0}} : im;

      assign back_last[ge] = res_valid[ge] && tag[ENTRY_TAG_W-1];
      assign back_row[ge*IDX_W+:IDX_W] = row;
      assign back_conj[ge*2*A_W+:2*A_W] = {-im, re};
      assign back_entry[ge*2*A_W+:2*A_W] = {im_out, re};
      assign back_col[ge*IDX_W+:IDX_W] = col;
    end

    for (gi = 0; gi < N; gi = gi + 1) begin : g_store
      integer slot;

      always @(posedge clk) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          if (res_valid[slot] && (back_col[slot*IDX_W+:IDX_W] == gi)) begin
            row_data_reg[gi*2*A_W+:2*A_W] <= back_entry[slot*2*A_W+:2*A_W];
          end
        end
      end
    end
  endgenerate

  // Store of the entries above the diagonal
  // Entry (l, m) is kept conjugated for row m, in RAM (l, m mod 2) at word
  // m / 2 less the first word of that RAM. The entries of one issue are two
  // adjacent columns of one row, so each RAM takes at most one write per
  // cycle, and row m reads one word from one RAM of every column l < m.
  reg [1:0] entry_valid;
  reg [2*IDX_W-1:0] entry_row;
  reg [2*IDX_W-1:0] entry_col;
  reg [2*2*A_W-1:0] entry_data;
  integer result;

  always @(*) begin
    entry_valid = 2'b00;
    entry_row   = {(2 * IDX_W) {1'b0}};
    entry_col   = {(2 * IDX_W) {1'b0}};
    entry_data  = {(2 * 2 * A_W) {1'b0}};
    for (result = 0; result < SLOTS; result = result + 1) begin
      if (res_valid[result]) begin
        if (back_col[result*IDX_W]) begin
          entry_valid[1] = 1'b1;
          entry_row[IDX_W+:IDX_W] = back_row[result*IDX_W+:IDX_W];
          entry_col[IDX_W+:IDX_W] = back_col[result*IDX_W+:IDX_W];
          entry_data[2*A_W+:2*A_W] = back_conj[result*2*A_W+:2*A_W];
        end else begin
          entry_valid[0] = 1'b1;
          entry_row[0+:IDX_W] = back_row[result*IDX_W+:IDX_W];
          entry_col[0+:IDX_W] = back_col[result*IDX_W+:IDX_W];
          entry_data[0+:2*A_W] = back_conj[result*2*A_W+:2*A_W];
        end
      end
    end
  end

  // The row whose last entry is back reads its entries left of the diagonal
  reg read_valid;
  reg [IDX_W-1:0] read_row;

  always @(*) begin
    read_valid = 1'b0;
    read_row   = {IDX_W{1'b0}};
    for (result = 0; result < SLOTS; result = result + 1) begin
      if (back_last[result]) begin
        read_valid = 1'b1;
        read_row   = back_row[result*IDX_W+:IDX_W];
      end
    end
  end

  // Read word of RAM (l, p) at lower_data word 2 * l + p
  wire [2*N*2*A_W-1:0] lower_data;
  genvar gp;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_lower_column
      for (gp = 0; gp < 2; gp = gp + 1) begin : g_parity
        localparam FIRST = ((gi + 1) % 2 == gp) ? gi + 1 : gi + 2;

        if (FIRST < N) begin : g_ram
          localparam USED = (N - 1 - FIRST) / 2 + 1;
          localparam DEPTH = (USED < 2) ? 2 : USED;
          localparam ADDR_W = $clog2(DEPTH);
          localparam [31:0] BASE = FIRST / 2;
          wire [IDX_W-1:0] col = entry_col[gp*IDX_W+:IDX_W];
          wire [ADDR_W-1:0] write_word = col[ADDR_W:1] - BASE[ADDR_W-1:0];
          wire [ADDR_W-1:0] read_word = read_row[ADDR_W:1] - BASE[ADDR_W-1:0];
          wire write_enable = entry_valid[gp] && (entry_row[gp*IDX_W+:IDX_W] == gi) && (col > gi);
          wire read_enable = read_valid && (read_row > gi) && (read_row[0] == gp);

          dl_ram_1r1w #(
              .WIDTH(2 * A_W),
              .DEPTH(DEPTH)
          ) u_lower (
              .clk(clk),
              .wr_en(write_enable),
              .wr_addr(write_word),
              .wr_data(entry_data[gp*2*A_W+:2*A_W]),
              .rd_en(read_enable),
              .rd_addr(read_word),
              .rd_data(lower_data[(gi*2+gp)*2*A_W+:2*A_W])
          );
        end else begin : g_none
          assign lower_data[(gi*2+gp)*2*A_W+:2*A_W] = {(2 * A_W) {1'b0}};
        end
      end
    end
  endgenerate

  // A row leaves one cycle after its last entry is back, with the entries
  // left of the diagonal from the store and the unused layers zero
  reg [N*2*A_W-1:0] row_out;
  integer p;

  always @(*) begin
    for (p = 0; p < N; p = p + 1) begin
      if (({1'b0, row_ready_index_reg} >= count_reg) || (p >= count_reg)) begin
        row_out[p*2*A_W+:2*A_W] = {(2 * A_W) {1'b0}};
      end else if (p < row_ready_index_reg) begin
        row_out[p*2*A_W+:2*A_W] = lower_data[(p*2+row_ready_index_reg[0])*2*A_W+:2*A_W];
      end else begin
        row_out[p*2*A_W+:2*A_W] = row_data_reg[p*2*A_W+:2*A_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_ready_reg <= 1'b0;
      row_valid_reg <= 1'b0;
    end else begin
      row_ready_reg <= |back_last;
      row_valid_reg <= row_ready_reg;
    end
    if (read_valid) begin
      row_ready_index_reg <= read_row;
    end
    row_index_reg <= row_ready_index_reg;
    out_data_reg  <= row_out;
  end

  assign out_valid = row_valid_reg;
  assign out_row   = row_index_reg;
  assign out_data  = out_data_reg;

endmodule
