// Bound assertions of dl_chan_ldl: RAM ports, the scaler queue and the A stream
`include "dl_defs.vh"

module dl_chan_ldl_checker #(
    parameter int N_LAYERS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy_reg,
    input logic m_valid,
    input logic u_write,
    input logic queue_push,
    input logic scale_go,
    input logic [$clog2(2*N_LAYERS):0] queue_count_reg,
    input logic w_set_reg,
    input logic a_start,
    input logic a_busy_reg,
    input logic a_set_reg,
    input logic a_hold,
    input logic a_valid,
    input logic [$clog2(N_LAYERS)-1:0] a_row,
    input logic [`DL_CHAN_SLOTS-1:0] a_res_valid,
    input logic [`DL_CHAN_SLOTS*$clog2(N_LAYERS)-1:0] a_res_row,
    input logic [`DL_CHAN_SLOTS*$clog2(N_LAYERS)-1:0] a_res_col
);

  // M rows and U results share the write ports of the U RAMs, so the M rows
  // must be in before the second column of U comes back
  a_u_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_valid && u_write));

  // The scaler queue holds the U and W entries of at most two pivots
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= 2 * N_LAYERS);
  a_queue_full :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push && !scale_go |-> queue_count_reg < 2 * N_LAYERS);
  a_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) scale_go |-> queue_count_reg != 0);

  // A reads the W and V set of the block before, never the one being written
  a_w_sets :
  assert property (@(posedge clk) disable iff (!rst_n) a_busy_reg && busy_reg |-> a_set_reg != w_set_reg);
  a_a_start :
  assert property (@(posedge clk) disable iff (!rst_n) a_start |-> !a_busy_reg);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_reg);

  // Rows of A leave in order 0 to N - 1, and only while the result stage takes them
  logic [$clog2(N_LAYERS)-1:0] next_row;

  always_ff @(posedge clk) begin
    if (!rst_n || a_start) begin
      next_row <= '0;
    end else if (a_valid) begin
      next_row <= next_row + 1'b1;
    end
  end

  a_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid |-> a_row == next_row);
  a_row_taken :
  assert property (@(posedge clk) disable iff (!rst_n) a_valid |-> !a_hold);

  // The store of the upper triangle of A has one write port per column
  // parity, so the entries back in one cycle must be of one row and of
  // different parity
  localparam int IDX_W = $clog2(N_LAYERS);

  function automatic logic a_results_apart(input logic [`DL_CHAN_SLOTS-1:0] valid,
                                           input logic [`DL_CHAN_SLOTS*IDX_W-1:0] row,
                                           input logic [`DL_CHAN_SLOTS*IDX_W-1:0] col);
    a_results_apart = 1'b1;
    for (int i = 0; i < `DL_CHAN_SLOTS; i++) begin
      for (int j = i + 1; j < `DL_CHAN_SLOTS; j++) begin
        if (valid[i] && valid[j] && ((row[i*IDX_W+:IDX_W] != row[j*IDX_W+:IDX_W]) ||
                                     (col[i*IDX_W] == col[j*IDX_W]))) begin
          a_results_apart = 1'b0;
        end
      end
    end
  endfunction

  a_store_ports :
  assert property (@(posedge clk) disable iff (!rst_n) a_results_apart(a_res_valid, a_res_row, a_res_col));

endmodule

bind dl_chan_ldl dl_chan_ldl_checker #(
    .N_LAYERS(N_LAYERS)
) u_dl_chan_ldl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .busy_reg(busy_reg),
    .m_valid(m_valid),
    .u_write(u_write),
    .queue_push(u_scaler.queue_push),
    .scale_go(u_scaler.scale_go),
    .queue_count_reg(u_scaler.queue_count_reg),
    .w_set_reg(w_set_reg),
    .a_start(a_start),
    .a_busy_reg(u_ainv.busy_reg),
    .a_set_reg(u_ainv.set_reg),
    .a_hold(a_hold),
    .a_valid(a_valid),
    .a_row(a_row),
    .a_res_valid(back_a_valid_reg),
    .a_res_row(u_ainv.back_row),
    .a_res_col(u_ainv.back_col)
);
