`include "dl_defs.vh"

// Delos-MIMO top level
//
// Nine units on one clock and one reset. dl_regs holds the cell contexts,
// dl_jobq fetches and schedules the jobs, dl_dma owns the AXI4 manager port,
// dl_tile buffers IQ, H and LLRs, dl_chan, dl_mf, dl_las and dl_soft form the
// detection pipeline, and dl_cmpl writes the completion records.
module dl_top #(
    parameter N_STREAMS = 32,
    parameter N_LAYERS  = 16,
    // dl_mf is built for 16 streams per cycle, so MF_COLS only records the
    // fixed value for software and the file lists.
    parameter MF_COLS   = 16,
    parameter MF_ROWS   = 16,
    parameter CHAN_MACS = 32,
    parameter N_ENGINES = 4,
    parameter N_LANES   = 2 * N_LAYERS
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    input wire [`DL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [`DL_AXIL_DATA_W-1:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [`DL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [`DL_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,

    // AXI4 manager
    output wire [`DL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`DL_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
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
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`DL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DL_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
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
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    output wire [`DL_NCELLS-1:0] irq
);

  // Register file
  wire global_enable;
  wire [`DL_NCELLS-1:0] cell_enable;
  wire [`DL_NCELLS-1:0] cell_abort_on_deadline;
  wire [`DL_NCELLS-1:0] cell_abort_start;
  wire [`DL_NCELLS-1:0] cell_doorbell;
  wire [`DL_NCELLS-1:0] cell_dring_clear;
  wire [`DL_NCELLS-1:0] cell_cring_clear;
  wire [`DL_NCELLS-1:0] cell_halted;
  wire [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_base;
  wire [`DL_NCELLS*`DL_ADDR_W-1:0] cell_win_limit;
  wire [`DL_NCELLS*`DL_WEIGHT_W-1:0] cell_weight;
  wire [`DL_NCELLS*`DL_DEADLINE_W-1:0] cell_deadline;
  wire [`DL_NCELLS*`DL_ADDR_W-1:0] cell_dring_base;
  wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_size;
  wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_prod;
  wire [`DL_NCELLS*`DL_ADDR_W-1:0] cell_cring_base;
  wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_size;
  wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_cons;
  wire [`DL_NCELLS*`DL_COALESCE_W-1:0] cell_coalesce;

  // Job queue
  wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_cons;
  wire [`DL_NCELLS-1:0] cell_dring_reading;
  wire [`DL_NCELLS-1:0] cell_busy;
  wire [`DL_NCELLS-1:0] cell_aborting;
  wire [`DL_NCELLS-1:0] irq_dlmiss_set;
  wire jobq_err_valid;
  wire [`DL_CELL_W-1:0] jobq_err_cell;
  wire [`DL_CODE_W-1:0] jobq_err_code;
  wire [`DL_ADDR_W-1:0] jobq_err_addr;
  wire rdc_valid;
  wire [`DL_ADDR_W-1:0] rdc_addr;
  wire [`DL_BEATS_W-1:0] rdc_beats;
  wire [`DL_DEST_W-1:0] rdc_dest;
  wire [`DL_DEST_INDEX_W-1:0] rdc_dest_index;
  wire [`DL_JOB_W-1:0] rdc_job;
  wire [`DL_CELL_W-1:0] rdc_cell;
  wire rdc_urgent;
  wire [`DL_ADDR_W-1:0] rdc_win_base;
  wire [`DL_ADDR_W-1:0] rdc_win_limit;
  wire turn_valid;
  wire [`DL_JOB_W-1:0] turn_job;
  wire [`DL_CELL_W-1:0] turn_cell;
  wire [`DL_TURN_TILES_W-1:0] turn_ntiles;
  wire [`DL_PRB_W-1:0] turn_prb0;
  wire [`DL_PRB_W-1:0] turn_block0;
  wire [`DL_TURN_TILES_W-1:0] turn_nblocks;
  wire [`DL_LLR_BYTES_W-1:0] turn_llr_bytes;
  wire [`DL_LAYERS_W-1:0] turn_layers;
  wire [`DL_QM_VEC_W-1:0] turn_qm;
  wire [`DL_SYMBOLS_W-1:0] turn_symbols;
  wire [`DL_PRB_W-1:0] turn_prb_count;
  wire [`DL_ADDR_W-1:0] turn_llr_addr;
  wire [`DL_STRIDE_W-1:0] turn_llr_stride;
  wire [`DL_ADDR_W-1:0] turn_sinr_addr;
  wire [`DL_ADDR_W-1:0] turn_win_base;
  wire [`DL_ADDR_W-1:0] turn_win_limit;
  wire tile_valid;
  wire [`DL_JOB_W-1:0] tile_job;
  wire [`DL_CELL_W-1:0] tile_cell;
  wire [`DL_ADDR_W-1:0] tile_iq_addr;
  wire [`DL_BEATS_W-1:0] tile_beats;
  wire [`DL_STREAMS_W-1:0] tile_streams;
  wire [`DL_SYMBOLS_W-1:0] tile_symbols;
  wire tile_first_of_block;
  wire tile_last_of_block;
  wire blk_valid;
  wire [`DL_JOB_W-1:0] blk_job;
  wire [`DL_CELL_W-1:0] blk_cell;
  wire [`DL_LAYERS_W-1:0] blk_layers;
  wire [`DL_STREAMS_W-1:0] blk_streams;
  wire [`DL_QM_VEC_W-1:0] blk_qm;
  wire [`DL_LAYER_MASK_W-1:0] blk_tp;
  wire blk_mode;
  wire [`DL_CAP_W-1:0] blk_cap;
  wire [`DL_NOISE_W-1:0] blk_noise;
  wire [`DL_HENTRY_W-1:0] blk_hentry;
  wire [`DL_BLOCK_TILES_W-1:0] blk_ntiles;
  wire [`DL_PRB_W-1:0] blk_block;
  wire kill_valid;
  wire [`DL_JOB_W-1:0] kill_job;
  wire cmp_valid;
  wire [`DL_JOB_W-1:0] cmp_job;
  wire [`DL_CELL_W-1:0] cmp_cell;
  wire [`DL_STATUS_W-1:0] cmp_status;
  wire [`DL_CODE_W-1:0] cmp_code;
  wire [`DL_FLAGS_W-1:0] cmp_flags;
  wire [31:0] cmp_tag;
  wire [15:0] cmp_slot;
  wire [31:0] cmp_res;
  wire [`DL_REC_WORD_W-1:0] cmp_iters;
  wire [`DL_REC_WORD_W-1:0] cmp_degraded;
  wire [31:0] cmp_age;
  wire [`DL_ADDR_W-1:0] cmp_err_addr;
  wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles;
  wire chan_singular_valid;
  wire [`DL_JOB_W-1:0] chan_singular_job;

  // DMA
  wire rdc_ready;
  wire irc_ready;
  wire rdd_valid;
  wire [1:0] rdd_dest;
  wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index;
  wire [`DL_BEATS_W-1:0] rdd_beat;
  wire [`DL_DATA_W-1:0] rdd_data;
  wire [`DL_JOB_W-1:0] rdd_job;
  wire rds_valid;
  wire [`DL_JOB_W-1:0] rds_job;
  wire [1:0] rds_dest;
  wire [`DL_DEST_INDEX_W-1:0] rds_dest_index;
  wire rds_error;
  wire [`DL_ADDR_W-1:0] rds_err_addr;
  wire rds_err_window;
  wire wrs_valid;
  wire wrs_src;
  wire [`DL_JOB_W-1:0] wrs_job;
  wire wrs_error;
  wire [`DL_ADDR_W-1:0] wrs_err_addr;
  wire wrs_err_window;
  wire [`DL_BEATS_W-1:0] wrs_err_first;
  wire [`DL_BEATS_W-1:0] wrs_err_end;
  wire [`DL_WR_TAG_W-1:0] wrs_tag;
  wire dma_idle;

  // Tile buffers
  wire turn_ready;
  wire tile_ready;
  wire turn_done_valid;
  wire [`DL_JOB_W-1:0] turn_done_job;
  wire turn_done_error;
  wire [`DL_ADDR_W-1:0] turn_done_err_addr;
  wire turn_done_err_window;
  wire [`DL_TURN_RES_W-1:0] turn_done_res;
  wire irc_valid;
  wire [`DL_ADDR_W-1:0] irc_addr;
  wire [`DL_BEATS_W-1:0] irc_beats;
  wire [`DL_DEST_INDEX_W-1:0] irc_dest_index;
  wire [`DL_JOB_W-1:0] irc_job;
  wire [`DL_CELL_W-1:0] irc_cell;
  wire [`DL_ADDR_W-1:0] irc_win_base;
  wire [`DL_ADDR_W-1:0] irc_win_limit;
  wire [`DL_DATA_W-1:0] chan_h_data;
  wire iq_valid;
  wire [`DL_DATA_W-1:0] iq_data;
  wire iq_first;
  wire iq_last;
  wire [`DL_RE_W-1:0] iq_re;
  wire iq_tile_last_re;
  wire [`DL_JOB_W-1:0] iq_job;
  wire [`DL_TAG_W-1:0] iq_tag;
  wire sinr_ready;
  wire llr_ready;
  wire tile_wrc_valid;
  wire [`DL_ADDR_W-1:0] tile_wrc_addr;
  wire [`DL_BEATS_W-1:0] tile_wrc_beats;
  wire [`DL_JOB_W-1:0] tile_wrc_job;
  wire [`DL_CELL_W-1:0] tile_wrc_cell;
  wire [`DL_ADDR_W-1:0] tile_wrc_win_base;
  wire [`DL_ADDR_W-1:0] tile_wrc_win_limit;
  wire [`DL_WR_TAG_W-1:0] tile_wrc_tag;
  wire tile_wrd_valid;
  wire [`DL_DATA_W-1:0] tile_wrd_data;
  wire [`DL_STRB_W-1:0] tile_wrd_strb;

  // Channel block
  wire blk_ready;
  wire chan_h_rd;
  wire [`DL_HENTRY_W-1:0] chan_h_entry;
  wire [5:0] chan_h_beat;
  wire hdone_valid;
  wire [`DL_HENTRY_W-1:0] hdone_hentry;
  wire [`DL_NCELLS-1:0] h_use_entry;
  wire lcf_valid;
  wire [`DL_SLOT_W-1:0] lcf_slot;
  wire [`DL_COORD_W-1:0] lcf_col;
  wire [2*N_LAYERS*`DL_GZ_W-1:0] lcf_gcol;
  wire [`DL_RCP_W-1:0] lcf_rcp_m;
  wire [`DL_RCP_E_W-1:0] lcf_rcp_e;
  wire scf_valid;
  wire [`DL_SLOT_W-1:0] scf_slot;
  wire [3:0] scf_layer;
  wire [`DL_GZ_W-2:0] scf_gpp;
  wire [`DL_RCP_W-1:0] scf_inv_mu_m;
  wire [`DL_RCP_E_W-1:0] scf_inv_mu_e;
  wire [`DL_RCP_W-1:0] scf_llr_m;
  wire [`DL_SCALE_E_W-1:0] scf_llr_e;
  wire [`DL_RCP_W-1:0] scf_inv_sigma2_m;
  wire [`DL_RCP_E_W-1:0] scf_inv_sigma2_e;
  wire sinr_valid;
  wire [`DL_JOB_W-1:0] sinr_job;
  wire [`DL_PRB_W-1:0] sinr_block;
  wire [255:0] sinr_data;
  wire mfh_wr_valid;
  wire [1:0] mfh_wr_bank;
  wire [$clog2(N_LAYERS)-1:0] mfh_wr_row;
  wire mfh_wr_beat;
  wire [`DL_DATA_W-1:0] mfh_wr_data;
  wire mfg_wr_valid;
  wire [1:0] mfg_wr_bank;
  wire [$clog2(N_LAYERS)-1:0] mfg_wr_row;
  wire [N_LAYERS*2*`DL_GZ_W+16-1:0] mfg_wr_data;
  wire mfa_wr_valid;
  wire [1:0] mfa_wr_bank;
  wire [$clog2(N_LAYERS)-1:0] mfa_wr_row;
  wire [N_LAYERS*2*`DL_A_W+8-1:0] mfa_wr_data;
  wire mfb_done_valid;
  wire [1:0] mfb_done_bank;
  wire [`DL_JOB_W-1:0] mfb_done_job;
  wire [`DL_SLOT_W-1:0] mfb_done_slot;
  wire [`DL_LAYERS_W-1:0] mfb_done_layers;
  wire [`DL_QM_VEC_W-1:0] mfb_done_qm;
  wire [`DL_LAYER_MASK_W-1:0] mfb_done_tp;
  wire mfb_done_mode;
  wire [`DL_CAP_W-1:0] mfb_done_cap;
  wire [`DL_BLOCK_TILES_W-1:0] mfb_done_ntiles;
  // The block index of a bank commit has no reader here
  wire [`DL_PRB_W-1:0] unused_mfb_done_block;
  wire mfb_done_killed;

  // Matched filter
  wire [3:0] mfb_free;
  wire iq_ready;
  wire mre_valid;
  wire [`DL_JOB_W-1:0] mre_job;
  wire [`DL_SLOT_W-1:0] mre_slot;
  wire [`DL_TAG_W-1:0] mre_tag;
  wire [`DL_RE_W-1:0] mre_re;
  wire mre_mode;
  wire [`DL_LAYER_MASK_W-1:0] mre_tp;
  wire [`DL_QM_VEC_W-1:0] mre_qm;
  wire [`DL_LAYERS_W-1:0] mre_layers;
  wire [`DL_CAP_W-1:0] mre_cap;
  wire mre_last_of_block;
  wire mre_last_of_tile;
  wire [2*N_LAYERS*`DL_Z_W-1:0] mre_z;
  wire [2*N_LAYERS*`DL_D_W-1:0] mre_d;
  wire [2*N_LAYERS*`DL_X_W-1:0] mre_x;

  // Search
  wire mre_ready;
  wire lre_valid;
  wire [`DL_JOB_W-1:0] lre_job;
  wire [`DL_SLOT_W-1:0] lre_slot;
  wire [`DL_TAG_W-1:0] lre_tag;
  wire [`DL_RE_W-1:0] lre_re;
  wire lre_mode;
  wire [`DL_LAYER_MASK_W-1:0] lre_tp;
  wire [`DL_QM_VEC_W-1:0] lre_qm;
  wire [`DL_LAYERS_W-1:0] lre_layers;
  wire [`DL_CAP_W-1:0] lre_cap;
  wire lre_last_of_block;
  wire lre_last_of_tile;
  wire [N_LANES*`DL_Z_W-1:0] lre_z;
  wire [N_LANES*`DL_D_W-1:0] lre_d;
  wire [N_LANES*`DL_X_W-1:0] lre_x;
  wire lre_searched;
  wire lre_degraded;
  wire [`DL_ITERS_W-1:0] lre_iters;

  // Soft output
  wire lre_ready;
  wire llr_valid;
  wire [`DL_JOB_W-1:0] llr_job;
  wire [`DL_TAG_W-1:0] llr_tag;
  wire [`DL_RE_W-1:0] llr_re;
  wire [N_LAYERS*`DL_RE_LLR_W-1:0] llr_data;
  wire slot_free_valid;
  wire [`DL_SLOT_W-1:0] slot_free_slot;
  wire racc_valid;
  wire [`DL_JOB_W-1:0] racc_job;
  wire [`DL_ITERS_W-1:0] racc_iters;
  wire racc_degraded;

  // Completions
  wire cmp_ready;
  wire cmpl_wrc_valid;
  wire [`DL_ADDR_W-1:0] cmpl_wrc_addr;
  wire [`DL_BEATS_W-1:0] cmpl_wrc_beats;
  wire [`DL_JOB_W-1:0] cmpl_wrc_job;
  wire [`DL_CELL_W-1:0] cmpl_wrc_cell;
  wire [`DL_ADDR_W-1:0] cmpl_wrc_win_base;
  wire [`DL_ADDR_W-1:0] cmpl_wrc_win_limit;
  wire cmpl_wrd_valid;
  wire [`DL_DATA_W-1:0] cmpl_wrd_data;
  wire [`DL_STRB_W-1:0] cmpl_wrd_strb;
  wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_prod;
  wire retire_valid;
  wire [`DL_CELL_W-1:0] retire_cell;
  wire retire_failed;
  wire [`DL_NCELLS-1:0] irq_cmpl_set;
  wire cmpl_err_valid;
  wire [`DL_CELL_W-1:0] cmpl_err_cell;
  wire [`DL_CODE_W-1:0] cmpl_err_code;
  wire [`DL_ADDR_W-1:0] cmpl_err_addr;
  wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_iters;
  wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_degraded;
  wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_jobs;
  wire cmpl_idle;

  // Write lanes of dl_dma: lane 0 is dl_tile, lane 1 is dl_cmpl
  wire tile_wrc_ready;
  wire tile_wrd_ready;
  wire cmpl_wrc_ready;
  wire cmpl_wrd_ready;

  // STATUS.idle also waits for a completion record still queued in dl_cmpl.
  wire block_idle = dma_idle && cmpl_idle;

  // dl_las takes a job's budget with its first channel block
  wire [`DL_BUDGET_W-1:0] blk_budget;
  wire las_budget_valid = blk_valid && blk_ready && (blk_block == 9'd0);

  dl_regs #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS (N_LAYERS),
      .N_ENGINES(N_ENGINES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .global_enable(global_enable),
      .cell_enable(cell_enable),
      .cell_abort_on_deadline(cell_abort_on_deadline),
      .cell_abort_start(cell_abort_start),
      .cell_doorbell(cell_doorbell),
      .cell_dring_clear(cell_dring_clear),
      .cell_cring_clear(cell_cring_clear),
      .cell_halted(cell_halted),
      .cell_win_base(cell_win_base),
      .cell_win_limit(cell_win_limit),
      .cell_weight(cell_weight),
      .cell_deadline(cell_deadline),
      .cell_dring_base(cell_dring_base),
      .cell_dring_size(cell_dring_size),
      .cell_dring_prod(cell_dring_prod),
      .cell_cring_base(cell_cring_base),
      .cell_cring_size(cell_cring_size),
      .cell_cring_cons(cell_cring_cons),
      .cell_coalesce(cell_coalesce),
      .dma_idle(block_idle),
      .cell_busy(cell_busy),
      .cell_aborting(cell_aborting),
      .cell_dring_cons(cell_dring_cons),
      .cell_dring_reading(cell_dring_reading),
      .cell_cring_prod(cell_cring_prod),
      .irq_cmpl_set(irq_cmpl_set),
      .irq_dlmiss_set(irq_dlmiss_set),
      .jobq_err_valid(jobq_err_valid),
      .jobq_err_cell(jobq_err_cell),
      .jobq_err_code(jobq_err_code),
      .jobq_err_addr(jobq_err_addr),
      .cmpl_err_valid(cmpl_err_valid),
      .cmpl_err_cell(cmpl_err_cell),
      .cmpl_err_code(cmpl_err_code),
      .cmpl_err_addr(cmpl_err_addr),
      .cell_cnt_cycles(cell_cnt_cycles),
      .cell_cnt_iters(cell_cnt_iters),
      .cell_cnt_degraded(cell_cnt_degraded),
      .cell_cnt_jobs(cell_cnt_jobs),
      .irq(irq)
  );

  dl_jobq #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS(N_LAYERS),
      .N_ENGINES(N_ENGINES)
  ) u_jobq (
      .clk(clk),
      .rst_n(rst_n),
      .global_enable(global_enable),
      .cell_enable(cell_enable),
      .cell_abort_on_deadline(cell_abort_on_deadline),
      .cell_abort_start(cell_abort_start),
      .cell_doorbell(cell_doorbell),
      .cell_dring_clear(cell_dring_clear),
      .cell_halted(cell_halted),
      .cell_win_base(cell_win_base),
      .cell_win_limit(cell_win_limit),
      .cell_weight(cell_weight),
      .cell_deadline(cell_deadline),
      .cell_dring_base(cell_dring_base),
      .cell_dring_size(cell_dring_size),
      .cell_dring_prod(cell_dring_prod),
      .cell_cring_size(cell_cring_size),
      .cell_cring_cons(cell_cring_cons),
      .cell_cring_prod(cell_cring_prod),
      .cell_dring_cons(cell_dring_cons),
      .cell_dring_reading(cell_dring_reading),
      .cell_busy(cell_busy),
      .cell_aborting(cell_aborting),
      .irq_dlmiss_set(irq_dlmiss_set),
      .jobq_err_valid(jobq_err_valid),
      .jobq_err_cell(jobq_err_cell),
      .jobq_err_code(jobq_err_code),
      .jobq_err_addr(jobq_err_addr),
      .rdc_valid(rdc_valid),
      .rdc_ready(rdc_ready),
      .rdc_addr(rdc_addr),
      .rdc_beats(rdc_beats),
      .rdc_dest(rdc_dest),
      .rdc_dest_index(rdc_dest_index),
      .rdc_job(rdc_job),
      .rdc_cell(rdc_cell),
      .rdc_urgent(rdc_urgent),
      .rdc_win_base(rdc_win_base),
      .rdc_win_limit(rdc_win_limit),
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
      .turn_valid(turn_valid),
      .turn_ready(turn_ready),
      .turn_job(turn_job),
      .turn_cell(turn_cell),
      .turn_ntiles(turn_ntiles),
      .turn_prb0(turn_prb0),
      .turn_block0(turn_block0),
      .turn_nblocks(turn_nblocks),
      .turn_llr_bytes(turn_llr_bytes),
      .turn_layers(turn_layers),
      .turn_qm(turn_qm),
      .turn_symbols(turn_symbols),
      .turn_prb_count(turn_prb_count),
      .turn_llr_addr(turn_llr_addr),
      .turn_llr_stride(turn_llr_stride),
      .turn_sinr_addr(turn_sinr_addr),
      .turn_win_base(turn_win_base),
      .turn_win_limit(turn_win_limit),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_job(tile_job),
      .tile_cell(tile_cell),
      .tile_iq_addr(tile_iq_addr),
      .tile_beats(tile_beats),
      .tile_streams(tile_streams),
      .tile_symbols(tile_symbols),
      .tile_first_of_block(tile_first_of_block),
      .tile_last_of_block(tile_last_of_block),
      .blk_valid(blk_valid),
      .blk_ready(blk_ready),
      .blk_job(blk_job),
      .blk_cell(blk_cell),
      .blk_layers(blk_layers),
      .blk_streams(blk_streams),
      .blk_qm(blk_qm),
      .blk_tp(blk_tp),
      .blk_mode(blk_mode),
      .blk_cap(blk_cap),
      .blk_budget(blk_budget),
      .blk_noise(blk_noise),
      .blk_hentry(blk_hentry),
      .blk_ntiles(blk_ntiles),
      .blk_block(blk_block),
      .turn_done_valid(turn_done_valid),
      .turn_done_job(turn_done_job),
      .turn_done_error(turn_done_error),
      .turn_done_err_addr(turn_done_err_addr),
      .turn_done_err_window(turn_done_err_window),
      .turn_done_res(turn_done_res),
      .hdone_valid(hdone_valid),
      .hdone_hentry(hdone_hentry),
      .h_use_entry(h_use_entry),
      .blk_done_valid(mfb_done_valid),
      .blk_done_job(mfb_done_job),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .cmp_valid(cmp_valid),
      .cmp_ready(cmp_ready),
      .cmp_job(cmp_job),
      .cmp_cell(cmp_cell),
      .cmp_status(cmp_status),
      .cmp_code(cmp_code),
      .cmp_flags(cmp_flags),
      .cmp_tag(cmp_tag),
      .cmp_slot(cmp_slot),
      .cmp_res(cmp_res),
      .cmp_iters(cmp_iters),
      .cmp_degraded(cmp_degraded),
      .cmp_age(cmp_age),
      .cmp_err_addr(cmp_err_addr),
      .retire_valid(retire_valid),
      .retire_cell(retire_cell),
      .retire_failed(retire_failed),
      .chan_singular_valid(chan_singular_valid),
      .chan_singular_job(chan_singular_job),
      .racc_valid(racc_valid),
      .racc_job(racc_job),
      .racc_iters(racc_iters),
      .racc_degraded(racc_degraded),
      .cell_cnt_cycles(cell_cnt_cycles)
  );


  dl_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .rdc_valid(rdc_valid),
      .rdc_ready(rdc_ready),
      .rdc_addr(rdc_addr),
      .rdc_beats(rdc_beats),
      .rdc_dest(rdc_dest),
      .rdc_dest_index(rdc_dest_index),
      .rdc_job(rdc_job),
      .rdc_cell(rdc_cell),
      .rdc_urgent(rdc_urgent),
      .rdc_win_base(rdc_win_base),
      .rdc_win_limit(rdc_win_limit),
      .irc_valid(irc_valid),
      .irc_ready(irc_ready),
      .irc_addr(irc_addr),
      .irc_beats(irc_beats),
      .irc_dest_index(irc_dest_index),
      .irc_job(irc_job),
      .irc_cell(irc_cell),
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
      .wrc_valid({cmpl_wrc_valid, tile_wrc_valid}),
      .wrc_ready({cmpl_wrc_ready, tile_wrc_ready}),
      .wrc_addr({cmpl_wrc_addr, tile_wrc_addr}),
      .wrc_beats({cmpl_wrc_beats, tile_wrc_beats}),
      .wrc_job({cmpl_wrc_job, tile_wrc_job}),
      .wrc_cell({cmpl_wrc_cell, tile_wrc_cell}),
      .wrc_win_base({cmpl_wrc_win_base, tile_wrc_win_base}),
      .wrc_win_limit({cmpl_wrc_win_limit, tile_wrc_win_limit}),
      .wrc_tag({{`DL_WR_TAG_W{1'b0}}, tile_wrc_tag}),
      .wrd_valid({cmpl_wrd_valid, tile_wrd_valid}),
      .wrd_ready({cmpl_wrd_ready, tile_wrd_ready}),
      .wrd_data({cmpl_wrd_data, tile_wrd_data}),
      .wrd_strb({cmpl_wrd_strb, tile_wrd_strb}),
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
      .dma_idle(dma_idle),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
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
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );


  dl_tile #(
      .N_LAYERS(N_LAYERS)
  ) u_tile (
      .clk(clk),
      .rst_n(rst_n),
      .turn_valid(turn_valid),
      .turn_ready(turn_ready),
      .turn_job(turn_job),
      .turn_cell(turn_cell),
      .turn_ntiles(turn_ntiles),
      .turn_prb0(turn_prb0),
      .turn_block0(turn_block0),
      .turn_nblocks(turn_nblocks),
      .turn_llr_bytes(turn_llr_bytes),
      .turn_layers(turn_layers),
      .turn_qm(turn_qm),
      .turn_symbols(turn_symbols),
      .turn_prb_count(turn_prb_count),
      .turn_llr_addr(turn_llr_addr),
      .turn_llr_stride(turn_llr_stride),
      .turn_sinr_addr(turn_sinr_addr),
      .turn_win_base(turn_win_base),
      .turn_win_limit(turn_win_limit),
      .tile_valid(tile_valid),
      .tile_ready(tile_ready),
      .tile_job(tile_job),
      .tile_cell(tile_cell),
      .tile_iq_addr(tile_iq_addr),
      .tile_beats(tile_beats),
      .tile_streams(tile_streams),
      .tile_symbols(tile_symbols),
      .tile_first_of_block(tile_first_of_block),
      .tile_last_of_block(tile_last_of_block),
      .turn_done_valid(turn_done_valid),
      .turn_done_job(turn_done_job),
      .turn_done_error(turn_done_error),
      .turn_done_err_addr(turn_done_err_addr),
      .turn_done_err_window(turn_done_err_window),
      .turn_done_res(turn_done_res),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .irc_valid(irc_valid),
      .irc_ready(irc_ready),
      .irc_addr(irc_addr),
      .irc_beats(irc_beats),
      .irc_dest_index(irc_dest_index),
      .irc_job(irc_job),
      .irc_cell(irc_cell),
      .irc_win_base(irc_win_base),
      .irc_win_limit(irc_win_limit),
      .rdd_valid(rdd_valid),
      .rdd_dest(rdd_dest),
      .rdd_dest_index(rdd_dest_index),
      .rdd_beat(rdd_beat),
      .rdd_data(rdd_data),
      .rdd_job(rdd_job),
      .chan_h_rd(chan_h_rd),
      .chan_h_entry(chan_h_entry),
      .chan_h_beat(chan_h_beat),
      .chan_h_data(chan_h_data),
      .h_use_entry(h_use_entry),
      .iq_valid(iq_valid),
      .iq_ready(iq_ready),
      .iq_data(iq_data),
      .iq_first(iq_first),
      .iq_last(iq_last),
      .iq_re(iq_re),
      .iq_tile_last_re(iq_tile_last_re),
      .iq_job(iq_job),
      .iq_tag(iq_tag),
      .sinr_valid(sinr_valid),
      .sinr_ready(sinr_ready),
      .sinr_job(sinr_job),
      .sinr_block(sinr_block),
      .sinr_data(sinr_data),
      .llr_valid(llr_valid),
      .llr_ready(llr_ready),
      .llr_job(llr_job),
      .llr_tag(llr_tag),
      .llr_re(llr_re),
      .llr_data(llr_data),
      .wrc_valid(tile_wrc_valid),
      .wrc_ready(tile_wrc_ready),
      .wrc_addr(tile_wrc_addr),
      .wrc_beats(tile_wrc_beats),
      .wrc_job(tile_wrc_job),
      .wrc_cell(tile_wrc_cell),
      .wrc_win_base(tile_wrc_win_base),
      .wrc_win_limit(tile_wrc_win_limit),
      .wrc_tag(tile_wrc_tag),
      .wrd_valid(tile_wrd_valid),
      .wrd_ready(tile_wrd_ready),
      .wrd_data(tile_wrd_data),
      .wrd_strb(tile_wrd_strb),
      .wrs_valid(wrs_valid),
      .wrs_src(wrs_src),
      .wrs_error(wrs_error),
      .wrs_err_addr(wrs_err_addr),
      .wrs_err_window(wrs_err_window),
      .wrs_err_first(wrs_err_first),
      .wrs_err_end(wrs_err_end),
      .wrs_tag(wrs_tag)
  );


  dl_chan #(
      .N_STREAMS(N_STREAMS),
      .N_LAYERS (N_LAYERS),
      .CHAN_MACS(CHAN_MACS)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .blk_valid(blk_valid),
      .blk_ready(blk_ready),
      .blk_job(blk_job),
      .blk_cell(blk_cell),
      .blk_layers(blk_layers),
      .blk_streams(blk_streams),
      .blk_qm(blk_qm),
      .blk_tp(blk_tp),
      .blk_mode(blk_mode),
      .blk_cap(blk_cap),
      .blk_noise(blk_noise),
      .blk_hentry(blk_hentry),
      .blk_ntiles(blk_ntiles),
      .blk_block(blk_block),
      .chan_h_rd(chan_h_rd),
      .chan_h_entry(chan_h_entry),
      .chan_h_beat(chan_h_beat),
      .chan_h_data(chan_h_data),
      .hdone_valid(hdone_valid),
      .hdone_entry(hdone_hentry),
      .slot_free_valid(slot_free_valid),
      .slot_free_slot(slot_free_slot),
      .kill_valid(kill_valid),
      .kill_job(kill_job),
      .lcf_valid(lcf_valid),
      .lcf_slot(lcf_slot),
      .lcf_col(lcf_col),
      .lcf_gcol(lcf_gcol),
      .lcf_rcp_m(lcf_rcp_m),
      .lcf_rcp_e(lcf_rcp_e),
      .scf_valid(scf_valid),
      .scf_slot(scf_slot),
      .scf_layer(scf_layer),
      .scf_gpp(scf_gpp),
      .scf_inv_mu_m(scf_inv_mu_m),
      .scf_inv_mu_e(scf_inv_mu_e),
      .scf_llr_m(scf_llr_m),
      .scf_llr_e(scf_llr_e),
      .scf_inv_sigma2_m(scf_inv_sigma2_m),
      .scf_inv_sigma2_e(scf_inv_sigma2_e),
      .sinr_valid(sinr_valid),
      .sinr_ready(sinr_ready),
      .sinr_job(sinr_job),
      .sinr_block(sinr_block),
      .sinr_data(sinr_data),
      .chan_singular_valid(chan_singular_valid),
      .chan_singular_job(chan_singular_job),
      .mfb_free(mfb_free),
      .mfh_wr_valid(mfh_wr_valid),
      .mfh_wr_bank(mfh_wr_bank),
      .mfh_wr_row(mfh_wr_row),
      .mfh_wr_beat(mfh_wr_beat),
      .mfh_wr_data(mfh_wr_data),
      .mfg_wr_valid(mfg_wr_valid),
      .mfg_wr_bank(mfg_wr_bank),
      .mfg_wr_row(mfg_wr_row),
      .mfg_wr_data(mfg_wr_data),
      .mfa_wr_valid(mfa_wr_valid),
      .mfa_wr_bank(mfa_wr_bank),
      .mfa_wr_row(mfa_wr_row),
      .mfa_wr_data(mfa_wr_data),
      .mfb_done_valid(mfb_done_valid),
      .mfb_done_bank(mfb_done_bank),
      .mfb_done_job(mfb_done_job),
      .mfb_done_slot(mfb_done_slot),
      .mfb_done_layers(mfb_done_layers),
      .mfb_done_qm(mfb_done_qm),
      .mfb_done_tp(mfb_done_tp),
      .mfb_done_mode(mfb_done_mode),
      .mfb_done_cap(mfb_done_cap),
      .mfb_done_ntiles(mfb_done_ntiles),
      .mfb_done_block(unused_mfb_done_block),
      .mfb_done_killed(mfb_done_killed)
  );


  dl_mf #(
      .N_LAYERS(N_LAYERS),
      .MF_ROWS (MF_ROWS)
  ) u_mf (
      .clk(clk),
      .rst_n(rst_n),
      .mfb_free(mfb_free),
      .mfh_wr_valid(mfh_wr_valid),
      .mfh_wr_bank(mfh_wr_bank),
      .mfh_wr_row(mfh_wr_row),
      .mfh_wr_beat(mfh_wr_beat),
      .mfh_wr_data(mfh_wr_data),
      .mfg_wr_valid(mfg_wr_valid),
      .mfg_wr_bank(mfg_wr_bank),
      .mfg_wr_row(mfg_wr_row),
      .mfg_wr_data(mfg_wr_data),
      .mfa_wr_valid(mfa_wr_valid),
      .mfa_wr_bank(mfa_wr_bank),
      .mfa_wr_row(mfa_wr_row),
      .mfa_wr_data(mfa_wr_data),
      .mfb_done_valid(mfb_done_valid),
      .mfb_done_bank(mfb_done_bank),
      .mfb_done_job(mfb_done_job),
      .mfb_done_slot(mfb_done_slot),
      .mfb_done_layers(mfb_done_layers),
      .mfb_done_qm(mfb_done_qm),
      .mfb_done_tp(mfb_done_tp),
      .mfb_done_mode(mfb_done_mode),
      .mfb_done_cap(mfb_done_cap),
      .mfb_done_ntiles(mfb_done_ntiles),
      .mfb_done_killed(mfb_done_killed),
      .iq_valid(iq_valid),
      .iq_ready(iq_ready),
      .iq_data(iq_data),
      .iq_first(iq_first),
      .iq_last(iq_last),
      .iq_re(iq_re),
      .iq_tile_last_re(iq_tile_last_re),
      .iq_job(iq_job),
      .iq_tag(iq_tag),
      .mre_valid(mre_valid),
      .mre_ready(mre_ready),
      .mre_job(mre_job),
      .mre_slot(mre_slot),
      .mre_tag(mre_tag),
      .mre_re(mre_re),
      .mre_mode(mre_mode),
      .mre_tp(mre_tp),
      .mre_qm(mre_qm),
      .mre_layers(mre_layers),
      .mre_cap(mre_cap),
      .mre_last_of_block(mre_last_of_block),
      .mre_last_of_tile(mre_last_of_tile),
      .mre_z(mre_z),
      .mre_d(mre_d),
      .mre_x(mre_x),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );


  dl_las #(
      .N_LAYERS (N_LAYERS),
      .N_ENGINES(N_ENGINES),
      .N_LANES  (N_LANES)
  ) u_las (
      .clk(clk),
      .rst_n(rst_n),
      .lcf_valid(lcf_valid),
      .lcf_slot(lcf_slot),
      .lcf_col(lcf_col),
      .lcf_gcol(lcf_gcol),
      .lcf_rcp_m(lcf_rcp_m),
      .lcf_rcp_e(lcf_rcp_e),
      .mre_valid(mre_valid),
      .mre_ready(mre_ready),
      .mre_job(mre_job),
      .mre_slot(mre_slot),
      .mre_tag(mre_tag),
      .mre_re(mre_re),
      .mre_mode(mre_mode),
      .mre_tp(mre_tp),
      .mre_qm(mre_qm),
      .mre_layers(mre_layers),
      .mre_cap(mre_cap),
      .mre_last_of_block(mre_last_of_block),
      .mre_last_of_tile(mre_last_of_tile),
      .mre_z(mre_z),
      .mre_d(mre_d),
      .mre_x(mre_x),
      .lre_valid(lre_valid),
      .lre_ready(lre_ready),
      .lre_job(lre_job),
      .lre_slot(lre_slot),
      .lre_tag(lre_tag),
      .lre_re(lre_re),
      .lre_mode(lre_mode),
      .lre_tp(lre_tp),
      .lre_qm(lre_qm),
      .lre_layers(lre_layers),
      .lre_cap(lre_cap),
      .lre_last_of_block(lre_last_of_block),
      .lre_last_of_tile(lre_last_of_tile),
      .lre_z(lre_z),
      .lre_d(lre_d),
      .lre_x(lre_x),
      .lre_searched(lre_searched),
      .lre_degraded(lre_degraded),
      .lre_iters(lre_iters),
      .budget_valid(las_budget_valid),
      .budget_job(blk_job),
      .budget_iters(blk_budget),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );


  dl_soft #(
      .N_LAYERS(N_LAYERS),
      .N_LANES (N_LANES)
  ) u_soft (
      .clk(clk),
      .rst_n(rst_n),
      .scf_valid(scf_valid),
      .scf_slot(scf_slot),
      .scf_layer(scf_layer),
      .scf_gpp(scf_gpp),
      .scf_inv_mu_m(scf_inv_mu_m),
      .scf_inv_mu_e(scf_inv_mu_e),
      .scf_llr_m(scf_llr_m),
      .scf_llr_e(scf_llr_e),
      .scf_inv_sigma2_m(scf_inv_sigma2_m),
      .scf_inv_sigma2_e(scf_inv_sigma2_e),
      .lre_valid(lre_valid),
      .lre_ready(lre_ready),
      .lre_job(lre_job),
      .lre_slot(lre_slot),
      .lre_tag(lre_tag),
      .lre_re(lre_re),
      .lre_mode(lre_mode),
      .lre_tp(lre_tp),
      .lre_qm(lre_qm),
      .lre_layers(lre_layers),
      .lre_cap(lre_cap),
      .lre_last_of_block(lre_last_of_block),
      .lre_last_of_tile(lre_last_of_tile),
      .lre_z(lre_z),
      .lre_d(lre_d),
      .lre_x(lre_x),
      .lre_searched(lre_searched),
      .lre_degraded(lre_degraded),
      .lre_iters(lre_iters),
      .llr_valid(llr_valid),
      .llr_ready(llr_ready),
      .llr_job(llr_job),
      .llr_tag(llr_tag),
      .llr_re(llr_re),
      .llr_data(llr_data),
      .slot_free_valid(slot_free_valid),
      .slot_free_slot(slot_free_slot),
      .racc_valid(racc_valid),
      .racc_job(racc_job),
      .racc_iters(racc_iters),
      .racc_degraded(racc_degraded),
      .kill_valid(kill_valid),
      .kill_job(kill_job)
  );


  dl_cmpl u_cmpl (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_valid(cmp_valid),
      .cmp_ready(cmp_ready),
      .cmp_job(cmp_job),
      .cmp_cell(cmp_cell),
      .cmp_status(cmp_status),
      .cmp_code(cmp_code),
      .cmp_flags(cmp_flags),
      .cmp_tag(cmp_tag),
      .cmp_slot(cmp_slot),
      .cmp_res(cmp_res),
      .cmp_iters(cmp_iters),
      .cmp_degraded(cmp_degraded),
      .cmp_age(cmp_age),
      .cmp_err_addr(cmp_err_addr),
      .racc_valid(racc_valid),
      .racc_cell(racc_job[`DL_JOB_W-1:1]),
      .racc_iters(racc_iters),
      .racc_degraded(racc_degraded),
      .wrc_valid(cmpl_wrc_valid),
      .wrc_ready(cmpl_wrc_ready),
      .wrc_addr(cmpl_wrc_addr),
      .wrc_beats(cmpl_wrc_beats),
      .wrc_job(cmpl_wrc_job),
      .wrc_cell(cmpl_wrc_cell),
      .wrc_win_base(cmpl_wrc_win_base),
      .wrc_win_limit(cmpl_wrc_win_limit),
      .wrd_valid(cmpl_wrd_valid),
      .wrd_ready(cmpl_wrd_ready),
      .wrd_data(cmpl_wrd_data),
      .wrd_strb(cmpl_wrd_strb),
      .wrs_valid(wrs_valid),
      .wrs_src(wrs_src),
      .wrs_job(wrs_job),
      .wrs_error(wrs_error),
      .wrs_err_addr(wrs_err_addr),
      .wrs_err_window(wrs_err_window),
      .cell_win_base(cell_win_base),
      .cell_win_limit(cell_win_limit),
      .cell_cring_base(cell_cring_base),
      .cell_cring_size(cell_cring_size),
      .cell_cring_clear(cell_cring_clear),
      .cell_coalesce(cell_coalesce),
      .cell_halted(cell_halted),
      .cell_cring_prod(cell_cring_prod),
      .retire_valid(retire_valid),
      .retire_cell(retire_cell),
      .retire_failed(retire_failed),
      .irq_cmpl_set(irq_cmpl_set),
      .cmpl_err_valid(cmpl_err_valid),
      .cmpl_err_cell(cmpl_err_cell),
      .cmpl_err_code(cmpl_err_code),
      .cmpl_err_addr(cmpl_err_addr),
      .cell_cnt_iters(cell_cnt_iters),
      .cell_cnt_degraded(cell_cnt_degraded),
      .cell_cnt_jobs(cell_cnt_jobs),
      .cmpl_idle(cmpl_idle)
  );

endmodule
