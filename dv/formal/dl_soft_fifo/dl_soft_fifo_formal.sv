// Formal wrapper of dl_soft_fifo: two tracked entries
`include "dl_defs.vh"

module dl_soft_fifo_formal #(
    parameter int WIDTH   = 6,
    parameter int DEPTH   = 4,
    parameter int JOB_LSB = 2
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic m_ready,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic [WIDTH-1:0] data_a,
    input logic [WIDTH-1:0] data_b
);

  localparam int SPACE = DEPTH + 2;
  localparam int JOB_W = `DL_JOB_W;

  logic m_valid;
  logic [WIDTH-1:0] m_data;
  logic [$clog2(DEPTH)+1:0] used;

  dl_soft_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .JOB_LSB(JOB_LSB)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_valid),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .used(used),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  always_comb assume (rst_n == !first_reg);

  // Producer keeps to the queue space
  always_comb assume (!s_valid || used < SPACE);

  // Tracked entries: a is pushed before b, each at most once
  typedef enum logic [1:0] {
    ABSENT,
    INSIDE,
    DOOMED,
    GONE
  } track_t;

  logic [WIDTH-1:0] data_a_reg;
  logic [WIDTH-1:0] data_b_reg;

  always_ff @(posedge clk) begin
    data_a_reg <= data_a;
    data_b_reg <= data_b;
  end

  track_t state_a;
  track_t state_b;

  wire push_a = s_valid && s_data == data_a;
  wire push_b = s_valid && s_data == data_b;
  wire pop = m_valid && m_ready;
  wire kill_a = kill_valid && kill_job == data_a[JOB_LSB+:JOB_W];
  wire kill_b = kill_valid && kill_job == data_b[JOB_LSB+:JOB_W];

  always_comb begin
    assume (data_a != data_b);
    assume (first_reg || (data_a == data_a_reg && data_b == data_b_reg));
    assume (!push_a || state_a == ABSENT);
    assume (!push_b || (state_b == ABSENT && state_a != ABSENT && !push_a));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_a <= ABSENT;
      state_b <= ABSENT;
    end else begin
      if (push_a) state_a <= INSIDE;
      else if (state_a == INSIDE && kill_a) state_a <= DOOMED;
      else if (state_a == INSIDE && pop && m_data == data_a) state_a <= GONE;

      if (push_b) state_b <= INSIDE;
      else if (state_b == INSIDE && kill_b) state_b <= DOOMED;
      else if (state_b == INSIDE && pop && m_data == data_b) state_b <= GONE;
    end
  end

  // Nothing invented, duplicated or shown after its kill
  a_a_inside :
  assert property (@(posedge clk) !rst_n || !(m_valid && m_data == data_a) || state_a == INSIDE);
  a_b_inside :
  assert property (@(posedge clk) !rst_n || !(m_valid && m_data == data_b) || state_b == INSIDE);

  // Order
  a_order :
  assert property (@(posedge clk) !rst_n || !(m_valid && m_data == data_b) || state_a != INSIDE);

  // Output of a job being killed is masked in the kill cycle
  a_kill_masked :
  assert property (@(posedge clk) !rst_n || !(m_valid && kill_valid && kill_job == m_data[JOB_LSB+:JOB_W]));

  // Progress: with m_ready held for three cycles an entry leaves, shown or
  // dropped, so a held entry cannot wait forever
  localparam int USED_W = $clog2(DEPTH) + 2;

  logic [2:0] ready_hist;
  logic [2:0] push_hist;
  logic [USED_W-1:0] used_1;
  logic [USED_W-1:0] used_2;
  logic [USED_W-1:0] used_3;
  logic [1:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 2'd0;
    end else if (settled != 2'd3) begin
      settled <= settled + 2'd1;
    end
    ready_hist <= {ready_hist[1:0], m_ready};
    push_hist <= {push_hist[1:0], s_valid};
    used_1 <= used;
    used_2 <= used_1;
    used_3 <= used_2;
  end

  wire [USED_W:0] used_bound = used_3 + push_hist[2] + push_hist[1] + push_hist[0];

  a_progress :
  assert property (@(posedge clk) !rst_n || settled != 2'd3 || ready_hist != 3'b111 ||
      used_3 == 0 || used < used_bound);

  // Occupancy
  a_used_range :
  assert property (@(posedge clk) !rst_n || used <= SPACE);
  a_used_counts :
  assert property (@(posedge clk) !rst_n || !(state_a == INSIDE || state_b == INSIDE) || used != 0);


  // Where a tracked entry is held: head slots first, then the RAM read in
  // flight, then the RAM from the read pointer
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int POS_W = $clog2(SPACE + 1);

  logic [WIDTH-1:0] held_data[SPACE];
  logic held_live[SPACE];
  logic held_valid[SPACE];
  logic window_ok;

  always_comb begin
    int n;
    n = 0;
    for (int k = 0; k < SPACE; k++) begin
      held_data[k]  = '0;
      held_live[k]  = 1'b0;
      held_valid[k] = 1'b0;
    end
    for (int k = 0; k < 2; k++) begin
      if (k < int'(u_fifo.head_count_reg)) begin
        held_data[n]  = u_fifo.head_reg[u_fifo.head_rd_reg ^ k[0]];
        held_live[n]  = u_fifo.head_live_reg[u_fifo.head_rd_reg ^ k[0]];
        held_valid[n] = 1'b1;
        n++;
      end
    end
    if (u_fifo.pending_reg) begin
      held_data[n]  = u_fifo.ram_data;
      held_live[n]  = u_fifo.pending_live_reg;
      held_valid[n] = 1'b1;
      n++;
    end
    window_ok = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < int'(u_fifo.stored_reg)) begin
        logic [ADDR_W-1:0] slot;
        slot = u_fifo.rd_ptr_reg + ADDR_W'(i);
        if (n < SPACE) begin
          held_data[n]  = u_fifo.u_ram.mem[slot];
          held_live[n]  = u_fifo.live_reg[slot];
          held_valid[n] = 1'b1;
        end
        if (u_fifo.job_reg[slot] != u_fifo.u_ram.mem[slot][JOB_LSB+:JOB_W]) window_ok = 1'b0;
        n++;
      end
    end
    if (n > SPACE) window_ok = 1'b0;
  end

  logic [POS_W-1:0] count_a;
  logic [POS_W-1:0] count_b;
  logic [POS_W-1:0] pos_a;
  logic [POS_W-1:0] pos_b;
  logic live_a;
  logic live_b;

  always_comb begin
    count_a = '0;
    count_b = '0;
    pos_a = '0;
    pos_b = '0;
    live_a = 1'b0;
    live_b = 1'b0;
    for (int k = 0; k < SPACE; k++) begin
      if (held_valid[k] && held_data[k] == data_a) begin
        count_a++;
        pos_a  = POS_W'(k);
        live_a = held_live[k];
      end
      if (held_valid[k] && held_data[k] == data_b) begin
        count_b++;
        pos_b  = POS_W'(k);
        live_b = held_live[k];
      end
    end
  end

  // Helper invariants for the induction, on the queue's own state
  h_pointers :
  assert property (@(posedge clk) !rst_n || (u_fifo.stored_reg <= DEPTH &&
      u_fifo.wr_ptr_reg == u_fifo.rd_ptr_reg + ADDR_W'(u_fifo.stored_reg) &&
      u_fifo.head_count_reg <= 2'd2 &&
      u_fifo.head_wr_reg == (u_fifo.head_rd_reg ^ u_fifo.head_count_reg[0]) && window_ok));
  h_held_a :
  assert property (@(posedge clk) !rst_n ||
      (state_a == INSIDE ? count_a == 1 && live_a :
       state_a == DOOMED ? count_a == 0 || (count_a == 1 && !live_a) : count_a == 0));
  h_held_b :
  assert property (@(posedge clk) !rst_n ||
      (state_b == INSIDE ? count_b == 1 && live_b :
       state_b == DOOMED ? count_b == 0 || (count_b == 1 && !live_b) : count_b == 0));
  h_pushed_first :
  assert property (@(posedge clk) !rst_n || state_b == ABSENT || state_a != ABSENT);
  h_order :
  assert property (@(posedge clk) !rst_n || !(state_a == INSIDE && state_b != ABSENT && count_b == 1) ||
      pos_a < pos_b);

endmodule
