// Formal wrapper of dl_dma_rd: read IDs, burst shape, windows and routing
`include "dl_defs.vh"

module dl_dma_rd_formal (
    input logic clk,
    input logic rst_n,

    input logic rdc_valid,
    input logic [`DL_ADDR_W-1:0] rdc_addr,
    input logic [`DL_BEATS_W-1:0] rdc_beats,
    input logic [`DL_DEST_W-1:0] rdc_dest,
    input logic [`DL_DEST_INDEX_W-1:0] rdc_dest_index,
    input logic [`DL_JOB_W-1:0] rdc_job,
    input logic rdc_urgent,
    input logic [`DL_ADDR_W-1:0] rdc_win_base,
    input logic [`DL_ADDR_W-1:0] rdc_win_limit,

    input logic irc_valid,
    input logic [`DL_ADDR_W-1:0] irc_addr,
    input logic [`DL_BEATS_W-1:0] irc_beats,
    input logic [`DL_DEST_INDEX_W-1:0] irc_dest_index,
    input logic [`DL_JOB_W-1:0] irc_job,
    input logic [`DL_ADDR_W-1:0] irc_win_base,
    input logic [`DL_ADDR_W-1:0] irc_win_limit,

    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,

    input logic m_axi_arready,
    input logic [`DL_AXI_ID_W-1:0] m_axi_rid,
    input logic [`DL_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,

    input logic [15:0] window_low,
    input logic [15:0] window_high
);

  localparam int ADDR_W = `DL_ADDR_W;
  localparam int DATA_W = `DL_DATA_W;
  localparam int ID_N = 16;

  logic rdc_ready;
  logic irc_ready;
  logic rdd_valid;
  logic [`DL_DEST_W-1:0] rdd_dest;
  logic [`DL_DEST_INDEX_W-1:0] rdd_dest_index;
  logic [`DL_BEATS_W-1:0] rdd_beat;
  logic [DATA_W-1:0] rdd_data;
  logic [`DL_JOB_W-1:0] rdd_job;
  logic rds_valid;
  logic [`DL_JOB_W-1:0] rds_job;
  logic [`DL_DEST_W-1:0] rds_dest;
  logic [`DL_DEST_INDEX_W-1:0] rds_dest_index;
  logic rds_error;
  logic [ADDR_W-1:0] rds_err_addr;
  logic rds_err_window;
  logic [`DL_AXI_ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic idle;

  dl_dma_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .rdc_valid(rdc_valid),
      .rdc_ready(rdc_ready),
      .rdc_addr(rdc_addr),
      .rdc_beats(rdc_beats),
      .rdc_dest(rdc_dest),
      .rdc_dest_index(rdc_dest_index),
      .rdc_job(rdc_job),
      .rdc_urgent(rdc_urgent),
      .rdc_win_base(rdc_win_base),
      .rdc_win_limit(rdc_win_limit),
      .irc_valid(irc_valid),
      .irc_ready(irc_ready),
      .irc_addr(irc_addr),
      .irc_beats(irc_beats),
      .irc_dest_index(irc_dest_index),
      .irc_job(irc_job),
      .irc_win_base(irc_win_base),
      .irc_win_limit(irc_win_limit),
      .rdd_valid(rdd_valid),
      .rdd_dest(rdd_dest),
      .rdd_dest_index(rdd_dest_index),
      .rdd_beat(rdd_beat),
      .rdd_data(rdd_data),
      .rdd_job(rdd_job),
      .rds_valid(rds_valid),
      .rds_job(rds_job),
      .rds_dest(rds_dest),
      .rds_dest_index(rds_dest_index),
      .rds_error(rds_error),
      .rds_err_addr(rds_err_addr),
      .rds_err_window(rds_err_window),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .job_killed(),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .idle(idle)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  always_comb assume (rst_n == !first_reg);

  // Every command lies in one 64 KiB region, whose number names its job and
  // destination, and its window is the slice window_low to window_high of
  // that region. Commands hold until taken.
  logic [15:0] window_low_reg;
  logic [15:0] window_high_reg;

  always_ff @(posedge clk) begin
    window_low_reg  <= window_low;
    window_high_reg <= window_high;
  end

  wire [16:0] rdc_end = {1'b0, rdc_addr[15:0]} + {2'b0, rdc_beats, 6'd0};
  wire [16:0] irc_end = {1'b0, irc_addr[15:0]} + {2'b0, irc_beats, 6'd0};

  always_comb begin
    assume (first_reg || (window_low == window_low_reg && window_high == window_high_reg));
    assume (rdc_addr[5:0] == 6'd0 && !rdc_end[16] && rdc_beats != 0);
    assume (rdc_job == rdc_addr[19:16] && rdc_dest == rdc_addr[21:20]);
    assume (rdc_win_base == {rdc_addr[ADDR_W-1:16], window_low});
    assume (rdc_win_limit == {rdc_addr[ADDR_W-1:16], window_high});
    assume (irc_addr[5:0] == 6'd0 && !irc_end[16] && irc_beats != 0);
    assume (irc_job == irc_addr[19:16] && irc_addr[21:20] == `DL_RD_IQ);
    assume (irc_win_base == {irc_addr[ADDR_W-1:16], window_low});
    assume (irc_win_limit == {irc_addr[ADDR_W-1:16], window_high});
  end

  // Memory: answers only open IDs, beat by beat, with the beat's address as
  // its data
  logic [ID_N-1:0] open_reg;
  logic [ADDR_W-1:0] open_addr[ID_N];
  logic [3:0] open_len[ID_N];
  logic [3:0] open_count[ID_N];

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire [3:0] r_id = m_axi_rid[3:0];

  logic [ADDR_W-1:0] r_addr;
  logic r_open;
  logic [3:0] r_len;
  logic [3:0] r_count;

  always_comb begin
    r_addr  = open_addr[r_id] + {{(ADDR_W - 10) {1'b0}}, open_count[r_id], 6'd0};
    r_open  = open_reg[r_id];
    r_len   = open_len[r_id];
    r_count = open_count[r_id];
  end

  always_comb begin
    assume (!m_axi_rvalid || (m_axi_rid < ID_N && r_open));
    assume (m_axi_rdata == DATA_W'(r_addr));
    assume (m_axi_rlast == (r_count == r_len));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
    end else begin
      for (int i = 0; i < ID_N; i++) begin
        if (ar_fire && m_axi_arid == i) begin
          open_reg[i] <= 1'b1;
          open_addr[i] <= m_axi_araddr;
          open_len[i] <= m_axi_arlen[3:0];
          open_count[i] <= 4'd0;
        end else if (r_fire && r_id == i) begin
          open_count[i] <= open_count[i] + 4'd1;
          if (m_axi_rlast) open_reg[i] <= 1'b0;
        end
      end
    end
  end

  logic [4:0] reads_open;

  always_comb begin
    reads_open = '0;
    for (int i = 0; i < ID_N; i++) reads_open += 5'(open_reg[i]);
  end

  // At most 16 reads open, each on its own ID
  a_reads_bound :
  assert property (@(posedge clk) !rst_n || reads_open <= 5'd16);
  a_arid_free :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid || (m_axi_arid < ID_N && !open_reg[m_axi_arid[3:0]]));

  // Burst shape: 1 to 16 beats on a beat boundary, inside one 4 KiB page
  wire [12:0] ar_page_end = {1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[6:0], 6'd0} + 13'd64;

  a_burst_shape :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid ||
      (m_axi_araddr[5:0] == 6'd0 && m_axi_arlen < 8'd16 && ar_page_end <= 13'h1000));

  // Every issued burst lies in its command's window
  wire [16:0] ar_last = {1'b0, m_axi_araddr[15:0]} + {5'b0, m_axi_arlen[5:0], 6'd0} + 17'd63;

  a_burst_window :
  assert property (@(posedge clk) !rst_n || !m_axi_arvalid ||
      (m_axi_araddr[15:0] >= window_low && ar_last <= {1'b0, window_high}));

  // Every data beat goes to the job and destination that asked for it
  a_data_route :
  assert property (@(posedge clk) !rst_n || !rdd_valid ||
      (rdd_job == rdd_data[19:16] && rdd_dest == rdd_data[21:20] && rdd_data[5:0] == 6'd0));

  // Helper invariants for the induction: every stage of the three cutters
  // and the AR register hold a burst of one region with that region's
  // window, and an ID is busy from its issue until its last beat is taken
  dl_dma_cut_helpers u_urgent_helpers (
      .clk(clk),
      .rst_n(rst_n),
      .window_low(window_low),
      .window_high(window_high),
      .active_reg(u_rd.u_cut_urgent.active_reg),
      .addr_reg(u_rd.u_cut_urgent.addr_reg),
      .remaining_reg(u_rd.u_cut_urgent.remaining_reg),
      .win_base_reg(u_rd.u_cut_urgent.win_base_reg),
      .win_limit_reg(u_rd.u_cut_urgent.win_limit_reg),
      .cut_valid_reg(u_rd.u_cut_urgent.cut_valid_reg),
      .cut_addr_reg(u_rd.u_cut_urgent.cut_addr_reg),
      .cut_beats_reg(u_rd.u_cut_urgent.cut_beats_reg),
      .cut_end_reg(u_rd.u_cut_urgent.cut_end_reg),
      .cut_win_base_reg(u_rd.u_cut_urgent.cut_win_base_reg),
      .cut_win_limit_reg(u_rd.u_cut_urgent.cut_win_limit_reg),
      .out_valid_reg(u_rd.u_cut_urgent.out_valid_reg),
      .out_in_window_reg(u_rd.u_cut_urgent.out_in_window_reg),
      .out_addr_reg(u_rd.u_cut_urgent.out_addr_reg),
      .out_len_reg(u_rd.u_cut_urgent.out_len_reg)
  );

  dl_dma_cut_helpers u_jobq_helpers (
      .clk(clk),
      .rst_n(rst_n),
      .window_low(window_low),
      .window_high(window_high),
      .active_reg(u_rd.u_cut_jobq.active_reg),
      .addr_reg(u_rd.u_cut_jobq.addr_reg),
      .remaining_reg(u_rd.u_cut_jobq.remaining_reg),
      .win_base_reg(u_rd.u_cut_jobq.win_base_reg),
      .win_limit_reg(u_rd.u_cut_jobq.win_limit_reg),
      .cut_valid_reg(u_rd.u_cut_jobq.cut_valid_reg),
      .cut_addr_reg(u_rd.u_cut_jobq.cut_addr_reg),
      .cut_beats_reg(u_rd.u_cut_jobq.cut_beats_reg),
      .cut_end_reg(u_rd.u_cut_jobq.cut_end_reg),
      .cut_win_base_reg(u_rd.u_cut_jobq.cut_win_base_reg),
      .cut_win_limit_reg(u_rd.u_cut_jobq.cut_win_limit_reg),
      .out_valid_reg(u_rd.u_cut_jobq.out_valid_reg),
      .out_in_window_reg(u_rd.u_cut_jobq.out_in_window_reg),
      .out_addr_reg(u_rd.u_cut_jobq.out_addr_reg),
      .out_len_reg(u_rd.u_cut_jobq.out_len_reg)
  );

  dl_dma_cut_helpers u_iq_helpers (
      .clk(clk),
      .rst_n(rst_n),
      .window_low(window_low),
      .window_high(window_high),
      .active_reg(u_rd.u_cut_iq.active_reg),
      .addr_reg(u_rd.u_cut_iq.addr_reg),
      .remaining_reg(u_rd.u_cut_iq.remaining_reg),
      .win_base_reg(u_rd.u_cut_iq.win_base_reg),
      .win_limit_reg(u_rd.u_cut_iq.win_limit_reg),
      .cut_valid_reg(u_rd.u_cut_iq.cut_valid_reg),
      .cut_addr_reg(u_rd.u_cut_iq.cut_addr_reg),
      .cut_beats_reg(u_rd.u_cut_iq.cut_beats_reg),
      .cut_end_reg(u_rd.u_cut_iq.cut_end_reg),
      .cut_win_base_reg(u_rd.u_cut_iq.cut_win_base_reg),
      .cut_win_limit_reg(u_rd.u_cut_iq.cut_win_limit_reg),
      .out_valid_reg(u_rd.u_cut_iq.out_valid_reg),
      .out_in_window_reg(u_rd.u_cut_iq.out_in_window_reg),
      .out_addr_reg(u_rd.u_cut_iq.out_addr_reg),
      .out_len_reg(u_rd.u_cut_iq.out_len_reg)
  );

  h_ids :
  assert property (@(posedge clk) !rst_n || ((open_reg & ~u_rd.id_busy_reg) == '0 &&
      (!u_rd.ar_valid_reg || (u_rd.id_busy_reg[u_rd.ar_id_reg] && !open_reg[u_rd.ar_id_reg]))));

endmodule
