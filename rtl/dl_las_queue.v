// Two-entry queue of dl_las that drops the entries of a killed job
`include "dl_defs.vh"

module dl_las_queue #(
    parameter WIDTH   = 64,
    parameter JOB_LSB = 0
) (
    input wire clk,
    input wire rst_n,

    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,

    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job
);

  localparam JOB_W = `DL_JOB_W;
  localparam DEPTH = 2;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] EMPTY = {COUNT_W{1'b0}};
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] entry_reg[0:DEPTH-1];
  reg [DEPTH-1:0] live_reg;
  reg [COUNT_W-1:0] count_reg;
  reg rd_reg;
  reg wr_reg;

  wire [WIDTH-1:0] head = entry_reg[rd_reg];
  wire head_killed = kill_valid && (head[JOB_LSB+:JOB_W] == kill_job);
  wire head_live = (count_reg != EMPTY) && live_reg[rd_reg] && !head_killed;
  wire push = s_valid && s_ready;
  wire pop = (count_reg != EMPTY) && (!head_live || m_ready);

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= EMPTY;
      rd_reg <= 1'b0;
      wr_reg <= 1'b0;
      live_reg <= {DEPTH{1'b0}};
    end else begin
      count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
      if (pop) begin
        rd_reg <= !rd_reg;
      end
      if (push) begin
        wr_reg <= !wr_reg;
      end
      if (kill_valid) begin
        for (k = 0; k < DEPTH; k = k + 1) begin
          if (entry_reg[k][JOB_LSB+:JOB_W] == kill_job) begin
            live_reg[k] <= 1'b0;
          end
        end
      end
      if (push) begin
        live_reg[wr_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push) begin
      entry_reg[wr_reg] <= s_data;
    end
  end

  assign s_ready = (count_reg != FULL);
  assign m_valid = head_live;
  assign m_data  = head;

endmodule
