`include "dl_defs.vh"

// AXI4 manager DMA
//
// Reads and writes run in two independent engines that share only the window
// rule and the idle status. Both cut every command into bursts of at most 16
// beats that stay inside one 4 KiB page, check each burst against the
// command's window and refuse any burst outside it.
module dl_dma (
    input wire clk,
    input wire rst_n,

    // Read commands from dl_jobq
    input wire rdc_valid,
    output wire rdc_ready,
    input wire [`DL_ADDR_W-1:0] rdc_addr,
    input wire [`DL_BEATS_W-1:0] rdc_beats,
    input wire [`DL_DEST_W-1:0] rdc_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rdc_dest_index,
    input wire [`DL_JOB_W-1:0] rdc_job,
    input wire [`DL_CELL_W-1:0] rdc_cell,
    input wire rdc_urgent,
    input wire [`DL_ADDR_W-1:0] rdc_win_base,
    input wire [`DL_ADDR_W-1:0] rdc_win_limit,

    // IQ read commands from dl_tile
    input wire irc_valid,
    output wire irc_ready,
    input wire [`DL_ADDR_W-1:0] irc_addr,
    input wire [`DL_BEATS_W-1:0] irc_beats,
    input wire [`DL_DEST_INDEX_W-1:0] irc_dest_index,
    input wire [`DL_JOB_W-1:0] irc_job,
    input wire [`DL_CELL_W-1:0] irc_cell,
    input wire [`DL_ADDR_W-1:0] irc_win_base,
    input wire [`DL_ADDR_W-1:0] irc_win_limit,

    // Read data and status
    output wire rdd_valid,
    output wire [`DL_DEST_W-1:0] rdd_dest,
    output wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    output wire [`DL_BEATS_W-1:0] rdd_beat,
    output wire [`DL_DATA_W-1:0] rdd_data,
    output wire [`DL_JOB_W-1:0] rdd_job,
    output wire rds_valid,
    output wire [`DL_JOB_W-1:0] rds_job,
    output wire [`DL_DEST_W-1:0] rds_dest,
    output wire [`DL_DEST_INDEX_W-1:0] rds_dest_index,
    output wire rds_error,
    output wire [`DL_ADDR_W-1:0] rds_err_addr,
    output wire rds_err_window,

    // Write commands and data, lane 0 from dl_tile, lane 1 from dl_cmpl
    input wire [`DL_WR_SRC_N-1:0] wrc_valid,
    output wire [`DL_WR_SRC_N-1:0] wrc_ready,
    input wire [2*`DL_ADDR_W-1:0] wrc_addr,
    input wire [2*`DL_BEATS_W-1:0] wrc_beats,
    input wire [2*`DL_JOB_W-1:0] wrc_job,
    input wire [2*`DL_CELL_W-1:0] wrc_cell,
    input wire [2*`DL_ADDR_W-1:0] wrc_win_base,
    input wire [2*`DL_ADDR_W-1:0] wrc_win_limit,
    input wire [2*`DL_WR_TAG_W-1:0] wrc_tag,
    input wire [`DL_WR_SRC_N-1:0] wrd_valid,
    output wire [`DL_WR_SRC_N-1:0] wrd_ready,
    input wire [2*`DL_DATA_W-1:0] wrd_data,
    input wire [2*`DL_STRB_W-1:0] wrd_strb,

    // Write status
    output wire wrs_valid,
    output wire wrs_src,
    output wire [`DL_JOB_W-1:0] wrs_job,
    output wire wrs_error,
    output wire [`DL_ADDR_W-1:0] wrs_err_addr,
    output wire wrs_err_window,
    output wire [`DL_BEATS_W-1:0] wrs_err_first,
    output wire [`DL_BEATS_W-1:0] wrs_err_end,
    output wire [`DL_WR_TAG_W-1:0] wrs_tag,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    output wire dma_idle,

    // AXI4 manager
    output wire [`DL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`DL_ADDR_W-1:0] m_axi_awaddr,
    output wire [`DL_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`DL_DATA_W-1:0] m_axi_wdata,
    output wire [`DL_STRB_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`DL_AXI_ID_W-1:0] m_axi_bid,
    input wire [`DL_AXI_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`DL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DL_ADDR_W-1:0] m_axi_araddr,
    output wire [`DL_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arqos,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`DL_AXI_ID_W-1:0] m_axi_rid,
    input wire [`DL_DATA_W-1:0] m_axi_rdata,
    input wire [`DL_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

  // AXI attribute fields
  localparam AXI_SIZE_W = 3;
  localparam AXI_BURST_W = 2;
  localparam AXI_CACHE_W = 4;
  localparam AXI_PROT_W = 3;
  localparam AXI_QOS_W = 4;
  localparam BEAT_SIZE = $clog2(`DL_STRB_W);
  localparam [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = BEAT_SIZE[AXI_SIZE_W-1:0];
  localparam [AXI_BURST_W-1:0] AXI_BURST_INCR = 1;
  localparam [AXI_CACHE_W-1:0] AXI_CACHE_NORMAL_BUFFERABLE = 'b0011;
  localparam [AXI_PROT_W-1:0] AXI_PROT_DATA_SECURE = 0;
  localparam [AXI_QOS_W-1:0] AXI_QOS_NONE = 0;

  wire read_idle;
  wire write_idle;
  reg idle_reg;

  // The kill broadcast is registered before it touches anything, so it lands
  // here one cycle after dl_jobq sends it. dl_dma_rd takes it as it arrives
  // and registers its own copy, which lands in the same cycle.
  reg kill_valid_reg;
  reg [`DL_JOB_W-1:0] kill_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
      kill_job_reg   <= {`DL_JOB_W{1'b0}};
    end else begin
      kill_valid_reg <= kill_valid;
      kill_job_reg   <= kill_job;
    end
  end

  wire [`DL_NJOBS-1:0] job_killed;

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
      .job_killed(job_killed),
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
      .idle(read_idle)
  );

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
      .kill_valid(kill_valid_reg),
      .kill_job(kill_job_reg),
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
      .idle(write_idle)
  );

  // Idle status
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= read_idle && write_idle && !rdc_valid && !irc_valid && !(|wrc_valid);
    end
  end

  // The cell is carried for the record only, the window already selects it.
  wire unused_cells = &{1'b0, rdc_cell, irc_cell, wrc_cell};

  assign dma_idle = idle_reg;

  assign m_axi_awsize = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXI_CACHE_NORMAL_BUFFERABLE;
  assign m_axi_awprot = AXI_PROT_DATA_SECURE;
  assign m_axi_awqos = AXI_QOS_NONE;
  assign m_axi_arsize = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AXI_CACHE_NORMAL_BUFFERABLE;
  assign m_axi_arprot = AXI_PROT_DATA_SECURE;
  assign m_axi_arqos = AXI_QOS_NONE;

endmodule
