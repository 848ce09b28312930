// Bound checker of dl_soft_fifo: a scoreboard of the entries held
`include "dl_defs.vh"

module dl_soft_fifo_checker #(
    parameter int WIDTH   = 64,
    parameter int DEPTH   = 8,
    parameter int JOB_LSB = 0
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH)+1:0] used,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job
);

  localparam int SPACE = DEPTH + 2;
  localparam int JOB_W = `DL_JOB_W;

  // Entries in push order. An entry present when its job is killed turns
  // dead and is never shown, and one pushed in the kill cycle stays live.
  logic [WIDTH-1:0] held_data[$];
  logic held_live[$];
  logic [WIDTH-1:0] expect_data;
  logic expect_found;

  always_comb begin
    expect_found = 1'b0;
    expect_data  = '0;
    for (int k = 0; k < held_data.size(); k++) begin
      if (held_live[k] && !expect_found) begin
        expect_found = 1'b1;
        expect_data  = held_data[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_data.delete();
      held_live.delete();
    end else begin
      if (m_valid && m_ready) begin
        while (held_data.size() != 0 && !held_live[0]) begin
          void'(held_data.pop_front());
          void'(held_live.pop_front());
        end
        if (held_data.size() != 0) begin
          void'(held_data.pop_front());
          void'(held_live.pop_front());
        end
      end
      if (kill_valid) begin
        for (int k = 0; k < held_data.size(); k++) begin
          if (held_data[k][JOB_LSB+:JOB_W] == kill_job) held_live[k] = 1'b0;
        end
      end
      if (s_valid) begin
        held_data.push_back(s_data);
        held_live.push_back(1'b1);
      end
    end
  end

  // Shown in push order, each live entry once, no dead one
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> expect_found && m_data == expect_data);

  a_fifo_kill_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> !(kill_valid && kill_job == m_data[JOB_LSB+:JOB_W]));

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> used < SPACE);

  a_fifo_used :
  assert property (@(posedge clk) disable iff (!rst_n) used <= SPACE);

  // With m_ready held for three cycles an entry leaves, shown or dropped
  a_fifo_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      used != 0 && m_ready ##1 m_ready ##1 m_ready |=>
      int'(used) < int'($past(used, 3)) + int'($past(s_valid, 3)) + int'($past(s_valid, 2)) +
          int'($past(s_valid)));

endmodule

bind dl_soft_fifo dl_soft_fifo_checker #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .JOB_LSB(JOB_LSB)
) u_dl_soft_fifo_checker (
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
