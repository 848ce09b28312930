// Bound assertions of dl_dma: command handshakes, AXI IDs, W channel, kill and idle
`include "dl_defs.vh"

module dl_dma_checker (
    input logic clk,
    input logic rst_n,
    input logic rdc_valid,
    input logic rdc_ready,
    input logic [`DL_ADDR_W-1:0] rdc_addr,
    input logic [`DL_BEATS_W-1:0] rdc_beats,
    input logic [1:0] rdc_dest,
    input logic [`DL_JOB_W-1:0] rdc_job,
    input logic rdc_urgent,
    input logic [`DL_ADDR_W-1:0] rdc_win_base,
    input logic [`DL_ADDR_W-1:0] rdc_win_limit,
    input logic irc_valid,
    input logic irc_ready,
    input logic [`DL_ADDR_W-1:0] irc_addr,
    input logic [`DL_BEATS_W-1:0] irc_beats,
    input logic [`DL_JOB_W-1:0] irc_job,
    input logic [`DL_ADDR_W-1:0] irc_win_base,
    input logic [`DL_ADDR_W-1:0] irc_win_limit,
    input logic rdd_valid,
    input logic [`DL_JOB_W-1:0] rdd_job,
    input logic rds_valid,
    input logic [`DL_JOB_W-1:0] rds_job,
    input logic [1:0] rds_dest,
    input logic rds_error,
    input logic rds_err_window,
    input logic [1:0] wrc_valid,
    input logic [1:0] wrc_ready,
    input logic [2*`DL_ADDR_W-1:0] wrc_addr,
    input logic [2*`DL_BEATS_W-1:0] wrc_beats,
    input logic [2*`DL_JOB_W-1:0] wrc_job,
    input logic [2*`DL_ADDR_W-1:0] wrc_win_base,
    input logic [2*`DL_ADDR_W-1:0] wrc_win_limit,
    input logic [1:0] wrd_valid,
    input logic [1:0] wrd_ready,
    input logic [2*`DL_DATA_W-1:0] wrd_data,
    input logic [2*`DL_STRB_W-1:0] wrd_strb,
    input logic wrs_valid,
    input logic wrs_src,
    input logic [`DL_JOB_W-1:0] wrs_job,
    input logic wrs_error,
    input logic wrs_err_window,
    input logic [`DL_BEATS_W-1:0] wrs_err_first,
    input logic [`DL_BEATS_W-1:0] wrs_err_end,
    input logic [3:0] wr_load_entry,
    input logic wr_issue,
    input logic wr_issue_src,
    input logic [`DL_JOB_W-1:0] wr_issue_job,
    input logic [3:0] wr_issue_entry,
    input logic [`DL_BURST_LEN_W-1:0] wr_issue_len,
    input logic [3:0] wr_report_entry,
    input logic wr_skid_valid,
    input logic kill_valid,
    input logic [`DL_JOB_W-1:0] kill_job,
    input logic dma_idle,
    input logic [`DL_AXI_ID_W-1:0] m_axi_arid,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [`DL_AXI_ID_W-1:0] m_axi_rid,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic m_axi_rlast,
    input logic [`DL_AXI_ID_W-1:0] m_axi_awid,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [`DL_DATA_W-1:0] m_axi_wdata,
    input logic [`DL_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [`DL_AXI_ID_W-1:0] m_axi_bid,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  // A killed job number stays marked from the cycle its kill lands until a
  // new job takes it with a descriptor fetch
  logic kill_landed;
  logic [`DL_JOB_W-1:0] kill_landed_job;
  logic [`DL_NJOBS-1:0] job_killed_before;
  logic [`DL_NJOBS-1:0] job_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_landed <= 1'b0;
      kill_landed_job <= '0;
      job_killed_before <= '0;
    end else begin
      kill_landed <= kill_valid;
      kill_landed_job <= kill_job;
      if (rdc_valid && rdc_ready && rdc_dest == `DL_RD_DESC) job_killed_before[rdc_job] <= 1'b0;
      if (kill_landed) job_killed_before[kill_landed_job] <= 1'b1;
    end
  end

  always_comb begin
    job_killed = job_killed_before;
    if (kill_landed) job_killed[kill_landed_job] = 1'b1;
  end

  // Open transactions by ID
  logic [15:0] reads_open;
  logic [ 7:0] writes_open;
  logic [ 5:0] write_cmds_open[2];
  logic [ 6:0] read_cmds_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
      writes_open <= '0;
      write_cmds_open[0] <= '0;
      write_cmds_open[1] <= '0;
      read_cmds_open <= '0;
    end else begin
      read_cmds_open <= read_cmds_open + 7'(rdc_valid && rdc_ready) + 7'(irc_valid && irc_ready) -
          7'(rds_valid);
      for (int id = 0; id < 16; id++) begin
        if (m_axi_arvalid && m_axi_arready && m_axi_arid == id) reads_open[id] <= 1'b1;
        else if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == id)
          reads_open[id] <= 1'b0;
      end
      for (int id = 0; id < 8; id++) begin
        if (m_axi_awvalid && m_axi_awready && m_axi_awid == id) writes_open[id] <= 1'b1;
        else if (m_axi_bvalid && m_axi_bready && m_axi_bid == id) writes_open[id] <= 1'b0;
      end
      for (int s = 0; s < 2; s++) begin
        write_cmds_open[s] <= write_cmds_open[s] + 6'(wrc_valid[s] && wrc_ready[s]) -
            6'(wrs_valid && wrs_src == s);
      end
    end
  end

  // Commands open per job number: reads of both sources, and dl_tile writes.
  // Completion records are left out, because a job's record may still be
  // written after its number is taken again.
  logic [6:0] job_reads_open[`DL_NJOBS];
  logic [5:0] job_writes_open[`DL_NJOBS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int j = 0; j < `DL_NJOBS; j++) begin
        job_reads_open[j]  <= '0;
        job_writes_open[j] <= '0;
      end
    end else begin
      for (int j = 0; j < `DL_NJOBS; j++) begin
        job_reads_open[j] <= job_reads_open[j] + 7'(rdc_valid && rdc_ready && rdc_job == j) +
            7'(irc_valid && irc_ready && irc_job == j) - 7'(rds_valid && rds_job == j);
        job_writes_open[j] <= job_writes_open[j] +
            6'(wrc_valid[`DL_WR_TILE] && wrc_ready[`DL_WR_TILE] && wrc_job[0+:`DL_JOB_W] == j) -
            6'(wrs_valid && wrs_src == `DL_WR_TILE && wrs_job == j);
      end
    end
  end

  // The killed-job marks clear at a job number's next descriptor fetch. That
  // is safe only because the number fetches again once every read and every
  // dl_tile write of its old job has reported (a report in the same cycle
  // counts).
  a_fetch_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdc_valid && rdc_ready && rdc_dest == `DL_RD_DESC |->
        job_reads_open[rdc_job] == 7'(rds_valid && rds_job == rdc_job));

  a_fetch_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdc_valid && rdc_ready && rdc_dest == `DL_RD_DESC |->
        job_writes_open[rdc_job] == 6'(wrs_valid && wrs_src == `DL_WR_TILE && wrs_job == rdc_job));

  // No dl_tile write burst of a job is issued once its kill has landed
  a_kill_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_issue && wr_issue_src == `DL_WR_TILE |-> !job_killed[wr_issue_job]);

  // Beats of each dl_tile write command that were issued, by command entry.
  // Bursts of a command are issued in order and a kill drops every one that
  // is left, so a status without an error names as not written exactly the
  // beats after the last issued burst, or nothing when every beat was issued.
  logic [`DL_BEATS_W-1:0] entry_beats[16];
  logic [`DL_BEATS_W-1:0] entry_issued[16];
  logic [3:0] report_entry;
  logic [`DL_BEATS_W-1:0] status_beats;
  logic [`DL_BEATS_W-1:0] status_issued;

  always_ff @(posedge clk) begin
    if (wrc_valid[`DL_WR_TILE] && wrc_ready[`DL_WR_TILE]) begin
      entry_beats[wr_load_entry]  <= wrc_beats[0+:`DL_BEATS_W];
      entry_issued[wr_load_entry] <= '0;
    end
    if (wr_issue && wr_issue_src == `DL_WR_TILE)
      entry_issued[wr_issue_entry] <= entry_issued[wr_issue_entry] + `DL_BEATS_W'(wr_issue_len) + 1'b1;
    report_entry <= wr_report_entry;
  end

  always_comb begin
    status_beats  = entry_beats[report_entry];
    status_issued = entry_issued[report_entry];
  end

  a_wrs_lost_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrs_valid && wrs_src == `DL_WR_TILE && !wrs_error |->
        (status_issued == status_beats) ? (wrs_err_first == 0 && wrs_err_end == 0) :
        (wrs_err_first == status_issued && wrs_err_end == status_beats));

  // Nothing leaves while in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !rdd_valid && !rds_valid && !wrs_valid);

  // dl_tile holds its IQ command until it is taken
  a_irc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    irc_valid && !irc_ready |=> irc_valid && $stable(
      {irc_addr, irc_beats, irc_job}
  ));

  a_rdc_beats :
  assert property (@(posedge clk) disable iff (!rst_n) rdc_valid |-> rdc_beats != 0);

  a_irc_beats :
  assert property (@(posedge clk) disable iff (!rst_n) irc_valid |-> irc_beats != 0);

  for (genvar s = 0; s < 2; s++) begin : g_src
    a_wrc_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      wrc_valid[s] && !wrc_ready[s] |=> wrc_valid[s] &&
          $stable(
        {wrc_addr[s*`DL_ADDR_W+:`DL_ADDR_W], wrc_beats[s*`DL_BEATS_W+:`DL_BEATS_W]}
    ));

    a_wrd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      wrd_valid[s] && !wrd_ready[s] |=> wrd_valid[s] &&
          $stable(
        {wrd_data[s*`DL_DATA_W+:`DL_DATA_W], wrd_strb[s*`DL_STRB_W+:`DL_STRB_W]}
    ));

    a_wrc_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
      wrc_valid[s] |-> wrc_beats[s*`DL_BEATS_W+:`DL_BEATS_W] != 0);

    // One status per command, never more
    a_wrs_balance :
    assert property (@(posedge clk) disable iff (!rst_n)
      wrs_valid && wrs_src == s |-> write_cmds_open[s] != 0);
  end

  // One write source granted at a time
  a_wrc_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !(wrc_ready[0] && wrc_ready[1]));

  // A W beat holds until WREADY, and the skid register fills only behind a
  // held output stage
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_w_skid_behind :
  assert property (@(posedge clk) disable iff (!rst_n) wr_skid_valid |-> m_axi_wvalid);

  // IDs: reads 0 to 15, writes 0 to 7, never two open at once
  a_arid_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid < 16);

  a_awid_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awid < 8);

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && m_axi_arready |-> !reads_open[m_axi_arid[3:0]]);

  a_awid_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && m_axi_awready |-> !writes_open[m_axi_awid[2:0]]);

  // No data of a job once its kill has landed (one cycle after the pulse,
  // because dl_dma registers it), but every command still reports
  a_kill_rdd :
  assert property (@(posedge clk) disable iff (!rst_n) rdd_valid |-> !job_killed[rdd_job]);

  a_rds_balance :
  assert property (@(posedge clk) disable iff (!rst_n) rds_valid |-> read_cmds_open != 0);

  // Job commands lie inside their cell's window, so the window check of
  // dl_dma never refuses a burst of a job and code 0x18 cannot be raised.
  // Commands of a killed job are loaded as killed and issue no burst, and the
  // cell's window registers may change after its abort, so they are left out.
  function automatic logic in_window(logic [`DL_ADDR_W-1:0] addr, logic [`DL_BEATS_W-1:0] beats,
                                     logic [`DL_ADDR_W-1:0] base, logic [`DL_ADDR_W-1:0] limit);
    logic [`DL_ADDR_W:0] end_byte;
    end_byte = {1'b0, addr} + ((`DL_ADDR_W + 1)'(beats) << `DL_BEAT_SHIFT) - 1'b1;
    return beats != 0 && addr >= base && end_byte <= {1'b0, limit};
  endfunction

  a_rdc_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdc_valid && rdc_dest != `DL_RD_DESC && !job_killed[rdc_job] |->
        in_window(rdc_addr, rdc_beats, rdc_win_base, rdc_win_limit));

  a_irc_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    irc_valid && !job_killed[irc_job] |-> in_window(irc_addr, irc_beats, irc_win_base, irc_win_limit));

  a_wrc_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrc_valid[`DL_WR_TILE] && !job_killed[wrc_job[0+:`DL_JOB_W]] |->
        in_window(wrc_addr[0+:`DL_ADDR_W], wrc_beats[0+:`DL_BEATS_W], wrc_win_base[0+:`DL_ADDR_W],
                  wrc_win_limit[0+:`DL_ADDR_W]));

  // Only descriptor fetches and completion records meet a window refusal,
  // and those raise ring errors, never code 0x18
  a_rds_window_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    rds_valid && rds_error && rds_err_window |-> rds_dest == `DL_RD_DESC);

  a_wrs_window_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    wrs_valid && wrs_error && wrs_err_window |-> wrs_src == `DL_WR_CMPL);

  // Idle means no transaction open
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_idle |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && reads_open == 0 && writes_open == 0 &&
        read_cmds_open == 0);

endmodule

bind dl_dma dl_dma_checker u_dl_dma_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rdc_valid(rdc_valid),
    .rdc_ready(rdc_ready),
    .rdc_addr(rdc_addr),
    .rdc_beats(rdc_beats),
    .rdc_dest(rdc_dest),
    .rdc_job(rdc_job),
    .rdc_urgent(rdc_urgent),
    .rdc_win_base(rdc_win_base),
    .rdc_win_limit(rdc_win_limit),
    .irc_valid(irc_valid),
    .irc_ready(irc_ready),
    .irc_addr(irc_addr),
    .irc_beats(irc_beats),
    .irc_job(irc_job),
    .irc_win_base(irc_win_base),
    .irc_win_limit(irc_win_limit),
    .rdd_valid(rdd_valid),
    .rdd_job(rdd_job),
    .rds_valid(rds_valid),
    .rds_job(rds_job),
    .rds_dest(rds_dest),
    .rds_error(rds_error),
    .rds_err_window(rds_err_window),
    .wrc_valid(wrc_valid),
    .wrc_ready(wrc_ready),
    .wrc_addr(wrc_addr),
    .wrc_beats(wrc_beats),
    .wrc_job(wrc_job),
    .wrc_win_base(wrc_win_base),
    .wrc_win_limit(wrc_win_limit),
    .wrd_valid(wrd_valid),
    .wrd_ready(wrd_ready),
    .wrd_data(wrd_data),
    .wrd_strb(wrd_strb),
    .wrs_valid(wrs_valid),
    .wrs_src(wrs_src),
    .wrs_job(wrs_job),
    .wrs_error(wrs_error),
    .wrs_err_window(wrs_err_window),
    .wrs_err_first(wrs_err_first),
    .wrs_err_end(wrs_err_end),
    .wr_load_entry(u_wr.cmd_free_index),
    .wr_issue(u_wr.issue),
    .wr_issue_src(u_wr.burst_src),
    .wr_issue_job(u_wr.burst_job),
    .wr_issue_entry(u_wr.burst_tag),
    .wr_issue_len(u_wr.burst_len),
    .wr_report_entry(u_wr.report_index),
    .wr_skid_valid(u_wr.skid_valid_reg),
    .kill_valid(kill_valid),
    .kill_job(kill_job),
    .dma_idle(dma_idle),
    .m_axi_arid(m_axi_arid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_awid(m_axi_awid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);
