// Formal wrapper of dl_dma_wr: write IDs, burst shape, windows, W order and status
`include "dl_defs.vh"

module dl_dma_wr_formal (
    input logic clk,
    input logic rst_n,

    input logic [1:0] wrc_valid,
    input logic [2*`DL_ADDR_W-1:0] wrc_addr,
    input logic [2*`DL_BEATS_W-1:0] wrc_beats,
    input logic [2*`DL_JOB_W-1:0] wrc_job,
    input logic [2*`DL_ADDR_W-1:0] wrc_win_base,
    input logic [2*`DL_ADDR_W-1:0] wrc_win_limit,
    input logic [2*`DL_WR_TAG_W-1:0] wrc_tag,

    input logic [1:0] wrd_valid,
    input logic [2*`DL_DATA_W-1:0] wrd_data,
    input logic [2*`DL_STRB_W-1:0] wrd_strb,

    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [`DL_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,

    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic [`DL_NJOBS-1:0] job_killed,

    input logic [15:0] window_low,
    input logic [15:0] window_high
);

  localparam int ADDR_W = `DL_ADDR_W;
  localparam int BEATS_W = `DL_BEATS_W;
  localparam int JOB_W = `DL_JOB_W;
  localparam int ID_N = 8;
  localparam int AW_SLOTS = 16;
  localparam int CMD_N = 16;

  logic [1:0] wrc_ready;
  logic [1:0] wrd_ready;
  logic wrs_valid;
  logic wrs_src;
  logic [JOB_W-1:0] wrs_job;
  logic wrs_error;
  logic [ADDR_W-1:0] wrs_err_addr;
  logic wrs_err_window;
  logic [BEATS_W-1:0] wrs_err_first;
  logic [BEATS_W-1:0] wrs_err_end;
  logic [`DL_WR_TAG_W-1:0] wrs_tag;
  logic [`DL_AXI_ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic m_axi_awvalid;
  logic [`DL_DATA_W-1:0] m_axi_wdata;
  logic [`DL_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic idle;

  dl_dma_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .wrc_valid(wrc_valid),
      .wrc_ready(wrc_ready),
      .wrc_addr(wrc_addr),
      .wrc_beats(wrc_beats),
      .wrc_job(wrc_job),
      .wrc_win_base(wrc_win_base),
      .wrc_win_limit(wrc_win_limit),
      .wrc_tag(wrc_tag),
      .wrd_valid(wrd_valid),
      .wrd_ready(wrd_ready),
      .wrd_data(wrd_data),
      .wrd_strb(wrd_strb),
      .wrs_valid(wrs_valid),
      .wrs_src(wrs_src),
      .wrs_job(wrs_job),
      .wrs_error(wrs_error),
      .wrs_err_addr(wrs_err_addr),
      .wrs_err_window(wrs_err_window),
      .wrs_err_first(wrs_err_first),
      .wrs_err_end(wrs_err_end),
      .wrs_tag(wrs_tag),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .job_killed(job_killed),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .idle(idle)
  );

  // Reset in the first cycle only
  logic first_reg = 1'b1;

  always_ff @(posedge clk) first_reg <= 1'b0;

  always_comb assume (rst_n == !first_reg);

  // Every command lies in one 64 KiB region, whose number names its job, and
  // its window is the slice window_low to window_high of that region
  logic [15:0] window_low_reg;
  logic [15:0] window_high_reg;

  always_ff @(posedge clk) begin
    window_low_reg  <= window_low;
    window_high_reg <= window_high;
  end

  always_comb begin
    assume (first_reg || (window_low == window_low_reg && window_high == window_high_reg));
    for (int s = 0; s < 2; s++) begin
      logic [ADDR_W-1:0] addr;
      logic [BEATS_W-1:0] beats;
      logic [16:0] end_byte;
      addr = wrc_addr[s*ADDR_W+:ADDR_W];
      beats = wrc_beats[s*BEATS_W+:BEATS_W];
      end_byte = {1'b0, addr[15:0]} + {2'b0, beats, 6'd0};
      assume (addr[5:0] == 6'd0 && !end_byte[16] && beats != 0);
      assume (wrc_job[s*JOB_W+:JOB_W] == addr[19:16]);
      assume (wrc_win_base[s*ADDR_W+:ADDR_W] == {addr[ADDR_W-1:16], window_low});
      assume (wrc_win_limit[s*ADDR_W+:ADDR_W] == {addr[ADDR_W-1:16], window_high});
    end
  end

  // Memory: AWs in order for the W side, B only for an ID whose W beats are
  // all in
  logic [ID_N-1:0] open_reg;
  logic [ID_N-1:0] written_reg;
  logic [2:0] aw_id[AW_SLOTS];
  logic [3:0] aw_len[AW_SLOTS];
  logic [3:0] aw_head;
  logic [3:0] aw_tail;
  logic [4:0] aw_count;
  logic [3:0] w_beat;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  logic [2:0] head_id;
  logic [3:0] head_len;
  logic b_ok;

  always_comb begin
    head_id = aw_id[aw_head];
    head_len = aw_len[aw_head];
    b_ok = m_axi_bid < ID_N && open_reg[m_axi_bid[2:0]] && written_reg[m_axi_bid[2:0]];
  end

  always_comb assume (!m_axi_bvalid || b_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= '0;
      written_reg <= '0;
      aw_head <= '0;
      aw_tail <= '0;
      aw_count <= '0;
      w_beat <= '0;
    end else begin
      if (aw_fire) begin
        aw_id[aw_tail] <= m_axi_awid[2:0];
        aw_len[aw_tail] <= m_axi_awlen[3:0];
        aw_tail <= aw_tail + 4'd1;
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          aw_head <= aw_head + 4'd1;
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 4'd1;
        end
      end
      aw_count <= aw_count + 5'(aw_fire) - 5'(w_fire && m_axi_wlast);
      for (int i = 0; i < ID_N; i++) begin
        if (aw_fire && m_axi_awid == i) begin
          open_reg[i] <= 1'b1;
          written_reg[i] <= 1'b0;
        end else if (b_fire && m_axi_bid == i) begin
          open_reg[i] <= 1'b0;
        end
        if (w_fire && m_axi_wlast && head_id == i) written_reg[i] <= 1'b1;
      end
    end
  end

  // Commands open per job. All 16 commands can belong to one job, so the
  // count takes five bits.
  logic [4:0] job_open[1<<JOB_W];
  logic status_ok;

  always_comb status_ok = job_open[wrs_job] != 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < (1 << JOB_W); j++) job_open[j] <= '0;
    end else begin
      for (int j = 0; j < (1 << JOB_W); j++) begin
        job_open[j] <= job_open[j]
            + 5'(wrc_valid[0] && wrc_ready[0] && wrc_job[0+:JOB_W] == j)
            + 5'(wrc_valid[1] && wrc_ready[1] && wrc_job[JOB_W+:JOB_W] == j)
            - 5'(wrs_valid && wrs_job == j);
      end
    end
  end

  logic [3:0] writes_open;

  always_comb begin
    writes_open = '0;
    for (int i = 0; i < ID_N; i++) writes_open += 4'(open_reg[i]);
  end

  // At most 8 writes open, each on its own ID
  a_writes_bound :
  assert property (@(posedge clk) !rst_n || writes_open <= 4'd8);
  a_awid_free :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid || (m_axi_awid < ID_N && !open_reg[m_axi_awid[2:0]]));

  // Burst shape: 1 to 16 beats on a beat boundary, inside one 4 KiB page
  wire [12:0] aw_page_end = {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen[6:0], 6'd0} + 13'd64;

  a_burst_shape :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
      (m_axi_awaddr[5:0] == 6'd0 && m_axi_awlen < 8'd16 && aw_page_end <= 13'h1000));

  // Every issued burst lies in its command's window
  wire [16:0] aw_last = {1'b0, m_axi_awaddr[15:0]} + {5'b0, m_axi_awlen[5:0], 6'd0} + 17'd63;

  a_burst_window :
  assert property (@(posedge clk) !rst_n || !m_axi_awvalid ||
      (m_axi_awaddr[15:0] >= window_low && aw_last <= {1'b0, window_high}));

  // W beats only after their AW, in AW order, with WLAST on the last beat
  a_w_order :
  assert property (@(posedge clk) !rst_n || !m_axi_wvalid ||
      (aw_count != 0 && m_axi_wlast == (w_beat == head_len)));

  // A W beat holds until WREADY, through the skid register
  logic w_held_reg;
  logic [`DL_DATA_W-1:0] w_held_data_reg;
  logic [`DL_STRB_W-1:0] w_held_strb_reg;
  logic w_held_last_reg;

  always_ff @(posedge clk) begin
    w_held_reg <= rst_n && m_axi_wvalid && !m_axi_wready;
    w_held_data_reg <= m_axi_wdata;
    w_held_strb_reg <= m_axi_wstrb;
    w_held_last_reg <= m_axi_wlast;
  end

  a_w_hold :
  assert property (@(posedge clk) !rst_n || !w_held_reg || (m_axi_wvalid &&
      m_axi_wdata == w_held_data_reg && m_axi_wstrb == w_held_strb_reg && m_axi_wlast == w_held_last_reg));

  // Every status goes to a job with a command open
  a_status_job :
  assert property (@(posedge clk) !rst_n || !wrs_valid || status_ok);

  // Helper invariants for the induction: every cutter stage and the AW
  // register hold a burst of one region with that region's window, and an
  // ID is busy from its issue until its response is taken
  dl_dma_cut_helpers u_cut_helpers (
      .clk(clk),
      .rst_n(rst_n),
      .window_low(window_low),
      .window_high(window_high),
      .active_reg(u_wr.u_cut.active_reg),
      .addr_reg(u_wr.u_cut.addr_reg),
      .remaining_reg(u_wr.u_cut.remaining_reg),
      .win_base_reg(u_wr.u_cut.win_base_reg),
      .win_limit_reg(u_wr.u_cut.win_limit_reg),
      .cut_valid_reg(u_wr.u_cut.cut_valid_reg),
      .cut_addr_reg(u_wr.u_cut.cut_addr_reg),
      .cut_beats_reg(u_wr.u_cut.cut_beats_reg),
      .cut_end_reg(u_wr.u_cut.cut_end_reg),
      .cut_win_base_reg(u_wr.u_cut.cut_win_base_reg),
      .cut_win_limit_reg(u_wr.u_cut.cut_win_limit_reg),
      .out_valid_reg(u_wr.u_cut.out_valid_reg),
      .out_in_window_reg(u_wr.u_cut.out_in_window_reg),
      .out_addr_reg(u_wr.u_cut.out_addr_reg),
      .out_len_reg(u_wr.u_cut.out_len_reg)
  );
  h_ids :
  assert property (@(posedge clk) !rst_n || ((open_reg & ~u_wr.id_busy_reg) == '0 &&
      (!u_wr.aw_valid_reg || (u_wr.id_busy_reg[u_wr.aw_id_reg] && !open_reg[u_wr.aw_id_reg]))));

  // The count of each job is its commands in the table and its status on
  // the way out
  logic [4:0] job_held;
  logic jobs_ok;

  always_comb begin
    jobs_ok = 1'b1;
    for (int j = 0; j < (1 << JOB_W); j++) begin
      job_held = 5'(u_wr.wrs_valid_reg && u_wr.wrs_job_reg == j);
      for (int i = 0; i < CMD_N; i++) job_held += 5'(u_wr.cmd_valid_reg[i] && u_wr.cmd_job_reg[i] == j);
      if (job_open[j] != job_held) jobs_ok = 1'b0;
    end
  end

  h_jobs :
  assert property (@(posedge clk) !rst_n || jobs_ok);

endmodule
