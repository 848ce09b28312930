// Pivot scaling of dl_chan_ldl: the columns of L and the rows of V
//
// Entries of U below the diagonal and of W left of it wait in one queue in
// the order the factorization forms them, and one dl_chan_lscale takes them
// once their pivot reciprocal is back. Pivot p gives the L rows p + 1 and up
// of column p, then the V columns 0 to p - 1 of row p, and the scaler walks
// that order with counters, so the queue holds no tags.
`include "dl_defs.vh"

module dl_chan_scaler #(
    parameter N_LAYERS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire [`DL_LAYERS_W-1:0] layers,
    input wire [$clog2(N_LAYERS):0] count,
    input wire busy,

    input wire in_valid,
    input wire in_is_u,
    input wire [$clog2(N_LAYERS)-1:0] in_row,
    input wire [$clog2(N_LAYERS)-1:0] in_col,
    input wire [`DL_CHAN_U_W-1:0] in_re,
    input wire [`DL_CHAN_U_W-1:0] in_im,
    input wire [N_LAYERS-1:0] pivot_valid,
    input wire [N_LAYERS*`DL_RCP_W-1:0] pivot_m,
    input wire [N_LAYERS*`DL_RCP_E_W-1:0] pivot_e,

    output wire out_valid,
    output wire out_v,
    output wire [$clog2(N_LAYERS)-1:0] out_row,
    output wire [$clog2(N_LAYERS)-1:0] out_col,
    output wire [`DL_CHAN_U_W-1:0] out_re,
    output wire [`DL_CHAN_U_W-1:0] out_im
);

  localparam N = N_LAYERS;
  localparam IDX_W = $clog2(N_LAYERS);
  localparam U_W = `DL_CHAN_U_W;
  localparam L_W = `DL_CHAN_L_W;
  localparam M_W = `DL_RCP_W;
  localparam E_W = `DL_RCP_E_W;
  localparam U_WORD_W = 2 * U_W;
  // The queue holds the entries of at most two pivots
  localparam QUEUE_DEPTH = 2 * N;
  localparam QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam [IDX_W-1:0] TWO = 2;

  function automatic [U_W-1:0] wide_l;
    input [L_W-1:0] value;
    begin
      wide_l = {{(U_W - L_W) {value[L_W-1]}}, value};
    end
  endfunction

  // Queue
  reg [QUEUE_W-1:0] queue_wr_reg;
  reg [QUEUE_W-1:0] queue_rd_reg;
  reg [QUEUE_W:0] queue_count_reg;
  wire [U_WORD_W-1:0] queue_data;
  wire queue_push = in_valid && !(in_is_u && (in_row == in_col));
  wire [U_WORD_W-1:0] queue_in = in_is_u ? {in_im, in_re} : {wide_l(in_im[L_W-1:0]), wide_l(in_re[L_W-1:0])};

  // Walk
  reg [IDX_W-1:0] pivot_reg;
  reg [IDX_W-1:0] index_reg;
  reg scale_v_reg;
  reg scale_active_reg;

  wire [IDX_W:0] pivot = {1'b0, pivot_reg};
  wire [IDX_W:0] index = {1'b0, index_reg};
  wire scale_go = busy && scale_active_reg && pivot_valid[pivot_reg] &&
      (queue_count_reg != {(QUEUE_W + 1) {1'b0}});
  wire l_last = index == count - 1'b1;
  wire v_last = index == pivot - 1'b1;
  wire pivot_last = pivot == count - 1'b1;
  wire next_last = pivot + 1'b1 == count - 1'b1;

  dl_ram_1r1w #(
      .WIDTH(U_WORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .wr_en(queue_push),
      .wr_addr(queue_wr_reg),
      .wr_data(queue_in),
      .rd_en(scale_go),
      .rd_addr(queue_rd_reg),
      .rd_data(queue_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg <= {QUEUE_W{1'b0}};
      queue_rd_reg <= {QUEUE_W{1'b0}};
      queue_count_reg <= {(QUEUE_W + 1) {1'b0}};
    end else if (start) begin
      queue_wr_reg <= {QUEUE_W{1'b0}};
      queue_rd_reg <= {QUEUE_W{1'b0}};
      queue_count_reg <= {(QUEUE_W + 1) {1'b0}};
    end else begin
      if (queue_push) begin
        queue_wr_reg <= queue_wr_reg + 1'b1;
      end
      if (scale_go) begin
        queue_rd_reg <= queue_rd_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + queue_push - scale_go;
    end
  end

  // After the L rows of pivot p its V columns follow, except for pivot 0,
  // which has none. The last pivot has no L rows.
  always @(posedge clk) begin
    if (!rst_n) begin
      pivot_reg <= {IDX_W{1'b0}};
      index_reg <= {IDX_W{1'b0}};
      scale_v_reg <= 1'b0;
      scale_active_reg <= 1'b0;
    end else if (start) begin
      pivot_reg <= {IDX_W{1'b0}};
      index_reg <= {{(IDX_W - 1) {1'b0}}, 1'b1};
      scale_v_reg <= 1'b0;
      scale_active_reg <= layers > 1;
    end else if (scale_go) begin
      if (!scale_v_reg && !l_last) begin
        index_reg <= index_reg + 1'b1;
      end else if (!scale_v_reg && (pivot_reg != {IDX_W{1'b0}})) begin
        scale_v_reg <= 1'b1;
        index_reg   <= {IDX_W{1'b0}};
      end else if (scale_v_reg && !v_last) begin
        index_reg <= index_reg + 1'b1;
      end else if (pivot_last) begin
        scale_active_reg <= 1'b0;
      end else begin
        pivot_reg   <= pivot_reg + 1'b1;
        scale_v_reg <= next_last;
        index_reg   <= next_last ? {IDX_W{1'b0}} : pivot_reg + TWO;
      end
    end
  end

  reg scale_valid_reg;
  reg scale_mode_reg;
  reg [IDX_W-1:0] scale_row_reg;
  reg [IDX_W-1:0] scale_col_reg;
  reg [M_W-1:0] scale_m_reg;
  reg [E_W-1:0] scale_e_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
    end else begin
      scale_valid_reg <= scale_go;
    end
    scale_mode_reg <= scale_v_reg;
    scale_row_reg  <= scale_v_reg ? pivot_reg : index_reg;
    scale_col_reg  <= scale_v_reg ? index_reg : pivot_reg;
    scale_m_reg    <= pivot_m[pivot_reg*M_W+:M_W];
    scale_e_reg    <= pivot_e[pivot_reg*E_W+:E_W];
  end

  dl_chan_lscale #(
      .N_LAYERS(N_LAYERS),
      .U_W(U_W),
      .L_W(L_W)
  ) u_lscale (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scale_valid_reg),
      .in_v(scale_mode_reg),
      .in_row(scale_row_reg),
      .in_col(scale_col_reg),
      .in_u_re(queue_data[U_W-1:0]),
      .in_u_im(queue_data[U_WORD_W-1:U_W]),
      .in_m(scale_m_reg),
      .in_e(scale_e_reg),
      .out_valid(out_valid),
      .out_v(out_v),
      .out_row(out_row),
      .out_col(out_col),
      .out_re(out_re),
      .out_im(out_im)
  );

endmodule
