// Result queue of dl_soft: RAM storage with a two-entry output stage, and
// entries of a killed job are dropped
`include "dl_defs.vh"

module dl_soft_fifo #(
    parameter WIDTH   = 64,
    parameter DEPTH   = 8,
    parameter JOB_LSB = 0
) (
    input wire clk,
    input wire rst_n,

    input wire s_valid,
    input wire [WIDTH-1:0] s_data,

    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,

    output wire [$clog2(DEPTH)+1:0] used,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam JOB_W = `DL_JOB_W;
  localparam HEADS = 2;
  localparam HEAD_COUNT_W = 2;
  localparam [HEAD_COUNT_W:0] HEAD_LIMIT = HEADS;

  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [ADDR_W:0] stored_reg;
  reg [DEPTH-1:0] live_reg;
  reg [JOB_W-1:0] job_reg[0:DEPTH-1];
  reg pending_reg;
  reg pending_live_reg;

  reg [WIDTH-1:0] head_reg[0:HEADS-1];
  reg [HEADS-1:0] head_live_reg;
  reg [HEAD_COUNT_W-1:0] head_count_reg;
  reg head_rd_reg;
  reg head_wr_reg;

  wire [WIDTH-1:0] ram_data;

  wire [WIDTH-1:0] head = head_reg[head_rd_reg];
  wire head_killed = kill_valid && (head[JOB_LSB+:JOB_W] == kill_job);
  wire head_live = (head_count_reg != {HEAD_COUNT_W{1'b0}}) && head_live_reg[head_rd_reg] && !head_killed;
  wire head_pop = (head_count_reg != {HEAD_COUNT_W{1'b0}}) && (!head_live || m_ready);

  wire fetch = (stored_reg != 0) && (({1'b0, head_count_reg} + {{HEAD_COUNT_W{1'b0}}, pending_reg}) < HEAD_LIMIT);
  wire ram_killed = kill_valid && (job_reg[rd_ptr_reg] == kill_job);
  wire arrive_killed = kill_valid && (ram_data[JOB_LSB+:JOB_W] == kill_job);

  dl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .wr_en(s_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en(fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_data)
  );

  integer k;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      stored_reg <= {(ADDR_W + 1) {1'b0}};
      live_reg <= {DEPTH{1'b0}};
      pending_reg <= 1'b0;
      pending_live_reg <= 1'b0;
      head_live_reg <= {HEADS{1'b0}};
      head_count_reg <= {HEAD_COUNT_W{1'b0}};
      head_rd_reg <= 1'b0;
      head_wr_reg <= 1'b0;
    end else begin
      stored_reg <= stored_reg + {{ADDR_W{1'b0}}, s_valid} - {{ADDR_W{1'b0}}, fetch};
      if (s_valid) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (fetch) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      pending_reg <= fetch;
      pending_live_reg <= live_reg[rd_ptr_reg] && !ram_killed;

      if (kill_valid) begin
        for (k = 0; k < DEPTH; k = k + 1) begin
          if (job_reg[k] == kill_job) begin
            live_reg[k] <= 1'b0;
          end
        end
        for (k = 0; k < HEADS; k = k + 1) begin
          if (head_reg[k][JOB_LSB+:JOB_W] == kill_job) begin
            head_live_reg[k] <= 1'b0;
          end
        end
      end
      if (s_valid) begin
        live_reg[wr_ptr_reg] <= 1'b1;
      end

      head_count_reg <= head_count_reg + {{(HEAD_COUNT_W - 1) {1'b0}}, pending_reg} -
          {{(HEAD_COUNT_W - 1) {1'b0}}, head_pop};
      if (head_pop) begin
        head_rd_reg <= !head_rd_reg;
      end
      if (pending_reg) begin
        head_wr_reg <= !head_wr_reg;
        head_live_reg[head_wr_reg] <= pending_live_reg && !arrive_killed;
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      job_reg[wr_ptr_reg] <= s_data[JOB_LSB+:JOB_W];
    end
    if (pending_reg) begin
      head_reg[head_wr_reg] <= ram_data;
    end
  end

  assign m_valid = head_live;
  assign m_data = head;
  assign used = {1'b0, stored_reg} + {{(ADDR_W + 1) {1'b0}}, pending_reg} + {{ADDR_W{1'b0}}, head_count_reg};

endmodule
