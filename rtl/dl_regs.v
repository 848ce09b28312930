// Register file and AXI4-Lite subordinate
//
// We hold the global control and the eight cell contexts here and hand them to
// the job path as flat buses (cell n in slice n). The port takes one write and
// one read at a time. A write is applied at the edge that raises bvalid and a
// read is sampled at the edge that raises rvalid, so a read and a write that
// finish together see the old value. Ring errors from the job path, from
// dl_cmpl and from doorbell checks all land in the cell's error record.

`include "dl_defs.vh"

module dl_regs #(
    parameter N_STREAMS = 32,
    parameter N_LAYERS  = 16,
    parameter N_ENGINES = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire [`DL_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`DL_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [                1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`DL_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [`DL_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    output wire                                 global_enable,
    output wire [               `DL_NCELLS-1:0] cell_enable,
    output wire [               `DL_NCELLS-1:0] cell_abort_on_deadline,
    output wire [               `DL_NCELLS-1:0] cell_abort_start,
    output wire [               `DL_NCELLS-1:0] cell_doorbell,
    output wire [               `DL_NCELLS-1:0] cell_dring_clear,
    output wire [               `DL_NCELLS-1:0] cell_cring_clear,
    output wire [               `DL_NCELLS-1:0] cell_halted,
    output wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_win_base,
    output wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_win_limit,
    output wire [  `DL_NCELLS*`DL_WEIGHT_W-1:0] cell_weight,
    output wire [`DL_NCELLS*`DL_DEADLINE_W-1:0] cell_deadline,
    output wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_dring_base,
    output wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_size,
    output wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_prod,
    output wire [    `DL_NCELLS*`DL_ADDR_W-1:0] cell_cring_base,
    output wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_size,
    output wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_cons,
    output wire [`DL_NCELLS*`DL_COALESCE_W-1:0] cell_coalesce,

    input wire                                 dma_idle,
    input wire [               `DL_NCELLS-1:0] cell_busy,
    input wire [               `DL_NCELLS-1:0] cell_aborting,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_dring_cons,
    input wire [               `DL_NCELLS-1:0] cell_dring_reading,
    input wire [`DL_NCELLS*`DL_RING_IDX_W-1:0] cell_cring_prod,
    input wire [               `DL_NCELLS-1:0] irq_cmpl_set,
    input wire [               `DL_NCELLS-1:0] irq_dlmiss_set,

    input wire                  jobq_err_valid,
    input wire [`DL_CELL_W-1:0] jobq_err_cell,
    input wire [`DL_CODE_W-1:0] jobq_err_code,
    input wire [`DL_ADDR_W-1:0] jobq_err_addr,
    input wire                  cmpl_err_valid,
    input wire [`DL_CELL_W-1:0] cmpl_err_cell,
    input wire [`DL_CODE_W-1:0] cmpl_err_code,
    input wire [`DL_ADDR_W-1:0] cmpl_err_addr,

    input wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_cycles,
    input wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_iters,
    input wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_degraded,
    input wire [`DL_NCELLS*`DL_COUNTER_W-1:0] cell_cnt_jobs,

    output wire [`DL_NCELLS-1:0] irq
);

  localparam NCELLS = `DL_NCELLS;
  localparam IW = `DL_RING_IDX_W;
  localparam DW = `DL_AXIL_DATA_W;
  localparam [DW-1:0] ID_VALUE = 32'h444C_4D31;

  // Address map: global page at 0x000, cell n at 0x100 + n * 0x80
  localparam PAGE_LSB = 8;
  localparam CELL_LSB = 7;
  localparam BLOCK_W = `DL_AXIL_ADDR_W - CELL_LSB;
  localparam [BLOCK_W-1:0] CELL_FIRST_BLOCK = 5'd2;
  localparam [BLOCK_W-1:0] CELL_LAST_BLOCK = CELL_FIRST_BLOCK + NCELLS - 1;
  localparam BYTE_LSB = 2;
  localparam WORD_W = CELL_LSB - BYTE_LSB;
  localparam GWORD_W = `DL_AXIL_ADDR_W - BYTE_LSB;

  // Addresses above 32 bits, window and ring base granules
  localparam ADDR_HI_W = `DL_ADDR_W - DW;
  localparam ADDR_HI_PAD_W = DW - ADDR_HI_W;
  localparam WIN_LSB = `DL_BEAT_SHIFT;
  localparam CRING_LSB = `DL_REC_ENTRY_SHIFT;

  // Interrupt status bits
  localparam IRQ_W = 3;
  localparam IRQ_CMPL = 0;
  localparam IRQ_RING_ERR = 1;
  localparam IRQ_DLMISS = 2;

  localparam [`DL_WEIGHT_W-1:0] WEIGHT_MAX = 4'd8;

  // Word offsets inside a cell context
  localparam [WORD_W-1:0] REG_CTRL = 5'h00;
  localparam [WORD_W-1:0] REG_STATUS = 5'h01;
  localparam [WORD_W-1:0] REG_WIN_BASE_LO = 5'h02;
  localparam [WORD_W-1:0] REG_WIN_BASE_HI = 5'h03;
  localparam [WORD_W-1:0] REG_WIN_LIMIT_LO = 5'h04;
  localparam [WORD_W-1:0] REG_WIN_LIMIT_HI = 5'h05;
  localparam [WORD_W-1:0] REG_WEIGHT = 5'h06;
  localparam [WORD_W-1:0] REG_DEADLINE = 5'h07;
  localparam [WORD_W-1:0] REG_DRING_BASE_LO = 5'h08;
  localparam [WORD_W-1:0] REG_DRING_BASE_HI = 5'h09;
  localparam [WORD_W-1:0] REG_DRING_SIZE = 5'h0A;
  localparam [WORD_W-1:0] REG_DRING_PROD = 5'h0B;
  localparam [WORD_W-1:0] REG_DRING_CONS = 5'h0C;
  localparam [WORD_W-1:0] REG_CRING_BASE_LO = 5'h0D;
  localparam [WORD_W-1:0] REG_CRING_BASE_HI = 5'h0E;
  localparam [WORD_W-1:0] REG_CRING_SIZE = 5'h0F;
  localparam [WORD_W-1:0] REG_CRING_PROD = 5'h10;
  localparam [WORD_W-1:0] REG_CRING_CONS = 5'h11;
  localparam [WORD_W-1:0] REG_IRQ_STATUS = 5'h12;
  localparam [WORD_W-1:0] REG_IRQ_ENABLE = 5'h13;
  localparam [WORD_W-1:0] REG_COALESCE = 5'h14;
  localparam [WORD_W-1:0] REG_ERR_CODE = 5'h15;
  localparam [WORD_W-1:0] REG_ERR_ADDR_LO = 5'h16;
  localparam [WORD_W-1:0] REG_ERR_ADDR_HI = 5'h17;
  localparam [WORD_W-1:0] REG_CNT_CYCLES = 5'h18;
  localparam [WORD_W-1:0] REG_CNT_ITERS = 5'h19;
  localparam [WORD_W-1:0] REG_CNT_DEGRADED = 5'h1A;
  localparam [WORD_W-1:0] REG_CNT_DLMISS = 5'h1B;
  localparam [WORD_W-1:0] REG_CNT_JOBS = 5'h1C;

  // Global word offsets
  localparam [GWORD_W-1:0] GREG_ID = 10'h000;
  localparam [GWORD_W-1:0] GREG_PARAMS = 10'h001;
  localparam [GWORD_W-1:0] GREG_CTRL = 10'h002;
  localparam [GWORD_W-1:0] GREG_STATUS = 10'h003;
  localparam [GWORD_W-1:0] GREG_IRQ_SUMMARY = 10'h004;

  localparam [`DL_CODE_W-1:0] ERR_DOORBELL = `DL_RERR_PROD_OVERRUN;

  // PARAMS fields
  localparam PARAM_STREAMS_W = `DL_STREAMS_W;
  localparam PARAM_LAYERS_LSB = 8;
  localparam PARAM_LAYERS_W = `DL_LAYERS_W;
  localparam PARAM_ENGINES_LSB = 16;
  localparam PARAM_ENGINES_W = 3;
  localparam [PARAM_STREAMS_W-1:0] PARAM_STREAMS = N_STREAMS[PARAM_STREAMS_W-1:0];
  localparam [PARAM_LAYERS_W-1:0] PARAM_LAYERS = N_LAYERS[PARAM_LAYERS_W-1:0];
  localparam [PARAM_ENGINES_W-1:0] PARAM_ENGINES = N_ENGINES[PARAM_ENGINES_W-1:0];
  localparam [DW-1:0] PARAMS_VALUE = {
    {(DW - PARAM_ENGINES_LSB - PARAM_ENGINES_W) {1'b0}},
    PARAM_ENGINES,
    {(PARAM_ENGINES_LSB - PARAM_LAYERS_LSB - PARAM_LAYERS_W) {1'b0}},
    PARAM_LAYERS,
    {(PARAM_LAYERS_LSB - PARAM_STREAMS_W) {1'b0}},
    PARAM_STREAMS
  };

  // CTRL and STATUS fields
  localparam CTRL_W = 3;
  localparam STATUS_W = 4;

  integer n;

  // AXI4-Lite write capture
  reg aw_full_reg;
  reg [`DL_AXIL_ADDR_W-1:BYTE_LSB] aw_addr_reg;
  reg w_full_reg;
  reg [`DL_AXIL_DATA_W-1:0] w_data_reg;
  reg w_strb_full_reg;
  reg w_size_legal_reg;
  reg bvalid_reg;

  // AXI4-Lite read capture
  reg ar_full_reg;
  reg [`DL_AXIL_ADDR_W-1:BYTE_LSB] ar_addr_reg;
  reg rvalid_reg;
  reg [`DL_AXIL_DATA_W-1:0] rdata_reg;

  // Global state
  reg global_enable_reg;

  // Cell contexts
  reg ctrl_enable_reg[0:NCELLS-1];
  reg ctrl_abort_on_deadline_reg[0:NCELLS-1];
  reg halted_reg[0:NCELLS-1];
  reg [`DL_ADDR_W-1:WIN_LSB] win_base_reg[0:NCELLS-1];
  reg [`DL_ADDR_W-1:WIN_LSB] win_limit_reg[0:NCELLS-1];
  reg [`DL_WEIGHT_W-1:0] weight_reg[0:NCELLS-1];
  reg [`DL_DEADLINE_W-1:0] deadline_reg[0:NCELLS-1];
  reg [`DL_ADDR_W-1:WIN_LSB] dring_base_reg[0:NCELLS-1];
  reg [IW-1:0] dring_size_reg[0:NCELLS-1];
  reg [IW-1:0] dring_prod_reg[0:NCELLS-1];
  reg [`DL_ADDR_W-1:CRING_LSB] cring_base_reg[0:NCELLS-1];
  reg [IW-1:0] cring_size_reg[0:NCELLS-1];
  reg [IW-1:0] cring_cons_reg[0:NCELLS-1];
  reg [IRQ_W-1:0] irq_status_reg[0:NCELLS-1];
  reg [IRQ_W-1:0] irq_enable_reg[0:NCELLS-1];
  reg [`DL_COALESCE_W-1:0] coalesce_reg[0:NCELLS-1];
  reg [`DL_CODE_W-1:0] err_code_reg[0:NCELLS-1];
  reg [`DL_ADDR_W-1:0] err_addr_reg[0:NCELLS-1];
  reg [`DL_COUNTER_W-1:0] cnt_dlmiss_reg[0:NCELLS-1];
  reg [NCELLS-1:0] irq_reg;

  reg [NCELLS-1:0] abort_start_reg;
  reg [NCELLS-1:0] doorbell_reg;
  reg [NCELLS-1:0] busy_reg;

  // Handshakes
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire write_apply = aw_full_reg && w_full_reg && !bvalid_reg;

  // Ready is gated by rst_n itself so that an access in the first cycle
  // after reset is taken in that cycle and none is taken during reset. The
  // next write waits for the response of the one before.
  assign s_axil_awready = rst_n && !aw_full_reg && !bvalid_reg;
  assign s_axil_wready  = rst_n && !w_full_reg && !bvalid_reg;
  assign s_axil_arready = rst_n && !ar_full_reg && !rvalid_reg;
  assign s_axil_bvalid  = bvalid_reg;
  assign s_axil_bresp   = `DL_AXI_RESP_OKAY;
  assign s_axil_rvalid  = rvalid_reg;
  assign s_axil_rresp   = `DL_AXI_RESP_OKAY;
  assign s_axil_rdata   = rdata_reg;

  // Write decode
  wire [BLOCK_W-1:0] write_block = aw_addr_reg[`DL_AXIL_ADDR_W-1:CELL_LSB];
  wire write_global = aw_addr_reg[`DL_AXIL_ADDR_W-1:PAGE_LSB] == {(`DL_AXIL_ADDR_W - PAGE_LSB) {1'b0}};
  wire write_in_cells = (write_block >= CELL_FIRST_BLOCK) && (write_block <= CELL_LAST_BLOCK);
  wire [`DL_CELL_W-1:0] write_cell = write_block[`DL_CELL_W-1:0] - CELL_FIRST_BLOCK[`DL_CELL_W-1:0];
  wire [WORD_W-1:0] write_word = aw_addr_reg[CELL_LSB-1:BYTE_LSB];
  wire [DW-1:0] wdata = w_data_reg;
  wire write_ok = write_apply && w_strb_full_reg;

  // Legal ring size, a power of two from 2 to 1024, judged as the data arrives
  wire [DW-1:0] s_wdata_minus_one = s_axil_wdata - 1'b1;
  wire s_size_legal = (s_axil_wdata[DW-1:IW] == {(DW - IW) {1'b0}}) &&
      (s_axil_wdata[IW-1:1] != {(IW - 1) {1'b0}}) && ((s_axil_wdata & s_wdata_minus_one) == {DW{1'b0}});
  wire weight_legal = (wdata != {DW{1'b0}}) && (wdata <= {{(DW - `DL_WEIGHT_W) {1'b0}}, WEIGHT_MAX});

  // Selected cell views for the write path
  wire [IW-1:0] sel_dring_size = dring_size_reg[write_cell];
  wire [IW-1:0] sel_dring_mask = sel_dring_size | (sel_dring_size - {{(IW - 1) {1'b0}}, 1'b1});
  wire [IW-1:0] sel_cring_size = cring_size_reg[write_cell];
  wire [IW-1:0] sel_cring_mask = sel_cring_size | (sel_cring_size - {{(IW - 1) {1'b0}}, 1'b1});
  wire [IW-1:0] new_prod = wdata[IW-1:0] & sel_dring_mask;
  wire doorbell_moves = new_prod != dring_prod_reg[write_cell];
  wire sel_locked = ctrl_enable_reg[write_cell] || busy_reg[write_cell];
  wire sel_aborting = cell_aborting[write_cell];

  // Doorbell overrun, worked out for every cell
  // DRING_CONS steps a few cycles after a descriptor's read data arrives, so
  // the check counts a descriptor whose read is open as taken already. The
  // limit moves up by one instead of the index, and each cell compares its
  // own index before the write's cell is selected, which keeps an adder and a
  // select off the path from the index inputs.
  wire [NCELLS-1:0] doorbell_overrun;
  genvar ring;
  generate
    for (ring = 0; ring < NCELLS; ring = ring + 1) begin : g_overrun
      wire [IW-1:0] ring_size = dring_size_reg[ring];
      wire [IW-1:0] ring_mask = ring_size | (ring_size - {{(IW - 1) {1'b0}}, 1'b1});
      wire [IW-1:0] ring_posted = ((wdata[IW-1:0] & ring_mask) - cell_dring_cons[ring*IW+:IW]) & ring_mask;
      assign doorbell_overrun[ring] = cell_dring_reading[ring] ?
          (ring_posted == {IW{1'b0}} || ring_posted > ring_size + {{(IW - 1) {1'b0}}, 1'b1}) : (ring_posted > ring_size);
    end
  endgenerate

  // Per-cell write strobes
  reg [NCELLS-1:0] cell_write;
  always @(*) begin
    cell_write = {{(NCELLS - 1) {1'b0}}, write_ok && write_in_cells} << write_cell;
  end

  // Ring size writes
  // A legal size write clears the ring's indices at its own edge, so the
  // clears leave in the cycle the write is applied. We lock on STATUS.busy of
  // the cycle before, which keeps the busy input off these outputs. A disabled
  // cell becomes busy only through an abort, a register write of its own, and
  // the next write is applied late enough to see it.
  wire write_size = write_ok && w_size_legal_reg;
  reg [NCELLS-1:0] dring_size_write;
  reg [NCELLS-1:0] cring_size_write;
  always @(*) begin : size_writes
    integer k;
    for (k = 0; k < NCELLS; k = k + 1) begin
      dring_size_write[k] = cell_write[k] && write_size && write_word == REG_DRING_SIZE &&
          !ctrl_enable_reg[k] && !busy_reg[k];
      cring_size_write[k] = cell_write[k] && write_size && write_word == REG_CRING_SIZE &&
          !ctrl_enable_reg[k] && !busy_reg[k];
    end
  end

  wire [NCELLS-1:0] jobq_err_hit = {{(NCELLS - 1) {1'b0}}, jobq_err_valid} << jobq_err_cell;
  wire [NCELLS-1:0] cmpl_err_hit = {{(NCELLS - 1) {1'b0}}, cmpl_err_valid} << cmpl_err_cell;

  // AXI4-Lite channel state
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      aw_addr_reg <= {(`DL_AXIL_ADDR_W - 2) {1'b0}};
      w_full_reg <= 1'b0;
      w_data_reg <= {DW{1'b0}};
      w_strb_full_reg <= 1'b0;
      w_size_legal_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      ar_full_reg <= 1'b0;
      ar_addr_reg <= {(`DL_AXIL_ADDR_W - 2) {1'b0}};
      rvalid_reg <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr[`DL_AXIL_ADDR_W-1:BYTE_LSB];
      end else if (write_apply) begin
        aw_full_reg <= 1'b0;
      end

      if (w_fire) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_full_reg <= (s_axil_wstrb == {(DW / 8) {1'b1}});
        w_size_legal_reg <= s_size_legal;
      end else if (write_apply) begin
        w_full_reg <= 1'b0;
      end

      if (write_apply) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end

      if (ar_fire) begin
        ar_full_reg <= 1'b1;
        ar_addr_reg <= s_axil_araddr[`DL_AXIL_ADDR_W-1:BYTE_LSB];
      end else if (ar_full_reg) begin
        ar_full_reg <= 1'b0;
      end

      if (ar_full_reg) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // Global control
  always @(posedge clk) begin
    if (!rst_n) begin
      global_enable_reg <= 1'b0;
    end else if (write_ok && write_global && aw_addr_reg[PAGE_LSB-1:BYTE_LSB] == GREG_CTRL[PAGE_LSB-BYTE_LSB-1:0]) begin
      global_enable_reg <= wdata[0];
    end
  end

  // Cell contexts
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < NCELLS; n = n + 1) begin
        ctrl_enable_reg[n] <= 1'b0;
        ctrl_abort_on_deadline_reg[n] <= 1'b0;
        halted_reg[n] <= 1'b0;
        win_base_reg[n] <= {(`DL_ADDR_W - WIN_LSB) {1'b0}};
        win_limit_reg[n] <= {(`DL_ADDR_W - WIN_LSB) {1'b0}};
        weight_reg[n] <= {{(`DL_WEIGHT_W - 1) {1'b0}}, 1'b1};
        deadline_reg[n] <= {`DL_DEADLINE_W{1'b0}};
        dring_base_reg[n] <= {(`DL_ADDR_W - WIN_LSB) {1'b0}};
        dring_size_reg[n] <= 2;
        dring_prod_reg[n] <= {IW{1'b0}};
        cring_base_reg[n] <= {(`DL_ADDR_W - CRING_LSB) {1'b0}};
        cring_size_reg[n] <= 2;
        cring_cons_reg[n] <= {IW{1'b0}};
        irq_status_reg[n] <= {IRQ_W{1'b0}};
        irq_enable_reg[n] <= {IRQ_W{1'b0}};
        coalesce_reg[n] <= {`DL_COALESCE_W{1'b0}};
        err_code_reg[n] <= {`DL_CODE_W{1'b0}};
        err_addr_reg[n] <= {`DL_ADDR_W{1'b0}};
        cnt_dlmiss_reg[n] <= {`DL_COUNTER_W{1'b0}};
      end
      abort_start_reg <= {NCELLS{1'b0}};
      doorbell_reg <= {NCELLS{1'b0}};
      busy_reg <= {NCELLS{1'b0}};
    end else begin
      abort_start_reg <= {NCELLS{1'b0}};
      doorbell_reg <= {NCELLS{1'b0}};
      busy_reg <= cell_busy;

      for (n = 0; n < NCELLS; n = n + 1) begin
        // Register writes
        if (cell_write[n]) begin
          case (write_word)
            REG_CTRL: begin
              ctrl_abort_on_deadline_reg[n] <= wdata[1];
              if (wdata[2] && !sel_aborting) begin
                abort_start_reg[n] <= 1'b1;
                ctrl_enable_reg[n] <= 1'b0;
              end else if (!wdata[0]) begin
                ctrl_enable_reg[n] <= 1'b0;
              end else if (!sel_aborting) begin
                ctrl_enable_reg[n] <= 1'b1;
                halted_reg[n] <= 1'b0;
              end
            end
            REG_WIN_BASE_LO: if (!sel_locked) win_base_reg[n][31:WIN_LSB] <= wdata[31:WIN_LSB];
            REG_WIN_BASE_HI:
            if (!sel_locked) win_base_reg[n][`DL_ADDR_W-1:DW] <= wdata[ADDR_HI_W-1:0];
            REG_WIN_LIMIT_LO: if (!sel_locked) win_limit_reg[n][31:WIN_LSB] <= wdata[31:WIN_LSB];
            REG_WIN_LIMIT_HI:
            if (!sel_locked) win_limit_reg[n][`DL_ADDR_W-1:DW] <= wdata[ADDR_HI_W-1:0];
            REG_WEIGHT: if (weight_legal) weight_reg[n] <= wdata[`DL_WEIGHT_W-1:0];
            REG_DEADLINE: deadline_reg[n] <= wdata;
            REG_DRING_BASE_LO: if (!sel_locked) dring_base_reg[n][31:WIN_LSB] <= wdata[31:WIN_LSB];
            REG_DRING_BASE_HI:
            if (!sel_locked) dring_base_reg[n][`DL_ADDR_W-1:DW] <= wdata[ADDR_HI_W-1:0];
            REG_DRING_SIZE: begin
              if (dring_size_write[n]) begin
                dring_size_reg[n] <= wdata[IW-1:0];
                dring_prod_reg[n] <= {IW{1'b0}};
              end
            end
            REG_DRING_PROD: begin
              dring_prod_reg[n] <= new_prod;
              if (doorbell_moves && !doorbell_overrun[n]) begin
                doorbell_reg[n] <= 1'b1;
              end
            end
            REG_CRING_BASE_LO:
            if (!sel_locked) cring_base_reg[n][31:CRING_LSB] <= wdata[31:CRING_LSB];
            REG_CRING_BASE_HI:
            if (!sel_locked) cring_base_reg[n][`DL_ADDR_W-1:DW] <= wdata[ADDR_HI_W-1:0];
            REG_CRING_SIZE: begin
              if (cring_size_write[n]) begin
                cring_size_reg[n] <= wdata[IW-1:0];
                cring_cons_reg[n] <= {IW{1'b0}};
              end
            end
            REG_CRING_CONS: cring_cons_reg[n] <= wdata[IW-1:0] & sel_cring_mask;
            REG_IRQ_STATUS: irq_status_reg[n] <= irq_status_reg[n] & ~wdata[IRQ_W-1:0];
            REG_IRQ_ENABLE: irq_enable_reg[n] <= wdata[IRQ_W-1:0];
            REG_COALESCE: coalesce_reg[n] <= wdata;
            default: ;
          endcase
        end

        // Interrupt events win over a clear in the same cycle
        if (irq_cmpl_set[n]) begin
          irq_status_reg[n][IRQ_CMPL] <= 1'b1;
        end
        if (irq_dlmiss_set[n]) begin
          irq_status_reg[n][IRQ_DLMISS] <= 1'b1;
          cnt_dlmiss_reg[n] <= cnt_dlmiss_reg[n] + 1'b1;
        end

        // Ring errors, lowest priority first
        if (jobq_err_hit[n]) begin
          halted_reg[n] <= 1'b1;
          ctrl_enable_reg[n] <= 1'b0;
          irq_status_reg[n][IRQ_RING_ERR] <= 1'b1;
          err_code_reg[n] <= jobq_err_code;
          err_addr_reg[n] <= jobq_err_addr;
        end
        if (cmpl_err_hit[n]) begin
          halted_reg[n] <= 1'b1;
          ctrl_enable_reg[n] <= 1'b0;
          irq_status_reg[n][IRQ_RING_ERR] <= 1'b1;
          err_code_reg[n] <= cmpl_err_code;
          err_addr_reg[n] <= cmpl_err_addr;
        end
        if (cell_write[n] && write_word == REG_DRING_PROD && doorbell_overrun[n]) begin
          halted_reg[n] <= 1'b1;
          ctrl_enable_reg[n] <= 1'b0;
          irq_status_reg[n][IRQ_RING_ERR] <= 1'b1;
          err_code_reg[n] <= ERR_DOORBELL;
          err_addr_reg[n] <= {`DL_ADDR_W{1'b0}};
        end
      end
    end
  end

  // Interrupt outputs
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= {NCELLS{1'b0}};
    end else begin
      for (n = 0; n < NCELLS; n = n + 1) begin
        irq_reg[n] <= |(irq_status_reg[n] & irq_enable_reg[n]);
      end
    end
  end

  // Read decode
  wire [BLOCK_W-1:0] read_block = ar_addr_reg[`DL_AXIL_ADDR_W-1:CELL_LSB];
  wire read_global = ar_addr_reg[`DL_AXIL_ADDR_W-1:PAGE_LSB] == {(`DL_AXIL_ADDR_W - PAGE_LSB) {1'b0}};
  wire read_in_cells = (read_block >= CELL_FIRST_BLOCK) && (read_block <= CELL_LAST_BLOCK);
  wire [`DL_CELL_W-1:0] read_cell = read_block[`DL_CELL_W-1:0] - CELL_FIRST_BLOCK[`DL_CELL_W-1:0];
  wire [WORD_W-1:0] read_word = ar_addr_reg[CELL_LSB-1:BYTE_LSB];
  wire [IW-1:0] read_dring_size = dring_size_reg[read_cell];
  wire [IW-1:0] read_dring_mask = read_dring_size | (read_dring_size - {{(IW - 1) {1'b0}}, 1'b1});
  wire [IW-1:0] read_cring_size = cring_size_reg[read_cell];
  wire [IW-1:0] read_cring_mask = read_cring_size | (read_cring_size - {{(IW - 1) {1'b0}}, 1'b1});
  wire [`DL_ADDR_W-1:0] read_err_addr = err_addr_reg[read_cell];
  wire [IW-1:0] read_dring_cons = cell_dring_cons[read_cell*IW+:IW] & read_dring_mask;
  wire [IW-1:0] read_cring_prod = cell_cring_prod[read_cell*IW+:IW] & read_cring_mask;
  wire [`DL_ADDR_W-1:WIN_LSB] read_win_base = win_base_reg[read_cell];
  wire [`DL_ADDR_W-1:WIN_LSB] read_win_limit = win_limit_reg[read_cell];
  wire [`DL_ADDR_W-1:WIN_LSB] read_dring_base = dring_base_reg[read_cell];
  wire [`DL_ADDR_W-1:CRING_LSB] read_cring_base = cring_base_reg[read_cell];
  wire block_idle = !(|cell_busy) && dma_idle;

  reg [DW-1:0] read_cell_data;
  reg [DW-1:0] read_global_data;
  reg [DW-1:0] read_data;

  always @(*) begin
    case (read_word)
      REG_CTRL: begin
        read_cell_data = {
          {(DW - CTRL_W) {1'b0}},
          cell_aborting[read_cell],
          ctrl_abort_on_deadline_reg[read_cell],
          ctrl_enable_reg[read_cell]
        };
      end
      REG_STATUS: begin
        read_cell_data = {
          {(DW - STATUS_W) {1'b0}},
          irq_status_reg[read_cell][IRQ_DLMISS],
          halted_reg[read_cell],
          cell_aborting[read_cell],
          cell_busy[read_cell]
        };
      end
      REG_WIN_BASE_LO: read_cell_data = {read_win_base[DW-1:WIN_LSB], {WIN_LSB{1'b0}}};
      REG_WIN_BASE_HI: read_cell_data = {{ADDR_HI_PAD_W{1'b0}}, read_win_base[`DL_ADDR_W-1:DW]};
      REG_WIN_LIMIT_LO: read_cell_data = {read_win_limit[DW-1:WIN_LSB], {WIN_LSB{1'b1}}};
      REG_WIN_LIMIT_HI: read_cell_data = {{ADDR_HI_PAD_W{1'b0}}, read_win_limit[`DL_ADDR_W-1:DW]};
      REG_WEIGHT: read_cell_data = {{(DW - `DL_WEIGHT_W) {1'b0}}, weight_reg[read_cell]};
      REG_DEADLINE: read_cell_data = deadline_reg[read_cell];
      REG_DRING_BASE_LO: read_cell_data = {read_dring_base[DW-1:WIN_LSB], {WIN_LSB{1'b0}}};
      REG_DRING_BASE_HI: read_cell_data = {{ADDR_HI_PAD_W{1'b0}}, read_dring_base[`DL_ADDR_W-1:DW]};
      REG_DRING_SIZE: read_cell_data = {{(32 - IW) {1'b0}}, read_dring_size};
      REG_DRING_PROD: read_cell_data = {{(32 - IW) {1'b0}}, dring_prod_reg[read_cell]};
      REG_DRING_CONS: read_cell_data = {{(32 - IW) {1'b0}}, read_dring_cons};
      REG_CRING_BASE_LO: read_cell_data = {read_cring_base[DW-1:CRING_LSB], {CRING_LSB{1'b0}}};
      REG_CRING_BASE_HI: read_cell_data = {{ADDR_HI_PAD_W{1'b0}}, read_cring_base[`DL_ADDR_W-1:DW]};
      REG_CRING_SIZE: read_cell_data = {{(32 - IW) {1'b0}}, read_cring_size};
      REG_CRING_PROD: read_cell_data = {{(32 - IW) {1'b0}}, read_cring_prod};
      REG_CRING_CONS: read_cell_data = {{(32 - IW) {1'b0}}, cring_cons_reg[read_cell]};
      REG_IRQ_STATUS: read_cell_data = {{(DW - IRQ_W) {1'b0}}, irq_status_reg[read_cell]};
      REG_IRQ_ENABLE: read_cell_data = {{(DW - IRQ_W) {1'b0}}, irq_enable_reg[read_cell]};
      REG_COALESCE: read_cell_data = coalesce_reg[read_cell];
      REG_ERR_CODE: read_cell_data = {{(DW - `DL_CODE_W) {1'b0}}, err_code_reg[read_cell]};
      REG_ERR_ADDR_LO: read_cell_data = read_err_addr[DW-1:0];
      REG_ERR_ADDR_HI: read_cell_data = {{ADDR_HI_PAD_W{1'b0}}, read_err_addr[`DL_ADDR_W-1:DW]};
      REG_CNT_CYCLES: read_cell_data = cell_cnt_cycles[read_cell*`DL_COUNTER_W+:`DL_COUNTER_W];
      REG_CNT_ITERS: read_cell_data = cell_cnt_iters[read_cell*`DL_COUNTER_W+:`DL_COUNTER_W];
      REG_CNT_DEGRADED: read_cell_data = cell_cnt_degraded[read_cell*`DL_COUNTER_W+:`DL_COUNTER_W];
      REG_CNT_DLMISS: read_cell_data = cnt_dlmiss_reg[read_cell];
      REG_CNT_JOBS: read_cell_data = cell_cnt_jobs[read_cell*`DL_COUNTER_W+:`DL_COUNTER_W];
      default: read_cell_data = {DW{1'b0}};
    endcase
  end

  always @(*) begin
    case (ar_addr_reg[`DL_AXIL_ADDR_W-1:BYTE_LSB])
      GREG_ID: read_global_data = ID_VALUE;
      GREG_PARAMS: read_global_data = PARAMS_VALUE;
      GREG_CTRL: read_global_data = {{(DW - 1) {1'b0}}, global_enable_reg};
      GREG_STATUS: read_global_data = {{(DW - 1) {1'b0}}, block_idle};
      GREG_IRQ_SUMMARY: read_global_data = {{(32 - NCELLS) {1'b0}}, irq_reg};
      default: read_global_data = {DW{1'b0}};
    endcase
  end

  always @(*) begin
    if (read_global) begin
      read_data = read_global_data;
    end else if (read_in_cells) begin
      read_data = read_cell_data;
    end else begin
      read_data = {DW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= {DW{1'b0}};
    end else if (ar_full_reg) begin
      rdata_reg <= read_data;
    end
  end

  // Flat context buses
  genvar c;
  generate
    for (c = 0; c < NCELLS; c = c + 1) begin : g_cell_out
      assign cell_enable[c] = ctrl_enable_reg[c];
      assign cell_abort_on_deadline[c] = ctrl_abort_on_deadline_reg[c];
      assign cell_halted[c] = halted_reg[c];
      assign cell_win_base[c*`DL_ADDR_W+:`DL_ADDR_W] = {win_base_reg[c], {WIN_LSB{1'b0}}};
      assign cell_win_limit[c*`DL_ADDR_W+:`DL_ADDR_W] = {win_limit_reg[c], {WIN_LSB{1'b1}}};
      assign cell_weight[c*`DL_WEIGHT_W+:`DL_WEIGHT_W] = weight_reg[c];
      assign cell_deadline[c*`DL_DEADLINE_W+:`DL_DEADLINE_W] = deadline_reg[c];
      assign cell_dring_base[c*`DL_ADDR_W+:`DL_ADDR_W] = {dring_base_reg[c], {WIN_LSB{1'b0}}};
      assign cell_dring_size[c*IW+:IW] = dring_size_reg[c];
      assign cell_dring_prod[c*IW+:IW] = dring_prod_reg[c];
      assign cell_cring_base[c*`DL_ADDR_W+:`DL_ADDR_W] = {cring_base_reg[c], {CRING_LSB{1'b0}}};
      assign cell_cring_size[c*IW+:IW] = cring_size_reg[c];
      assign cell_cring_cons[c*IW+:IW] = cring_cons_reg[c];
      assign cell_coalesce[c*`DL_COALESCE_W+:`DL_COALESCE_W] = coalesce_reg[c];
    end
  endgenerate

  assign global_enable = global_enable_reg;
  assign cell_abort_start = abort_start_reg;
  assign cell_doorbell = doorbell_reg;
  assign cell_dring_clear = dring_size_write;
  assign cell_cring_clear = cring_size_write;
  assign irq = irq_reg;

  // Protection and byte-lane address bits carry nothing here
  wire unused_port_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[BYTE_LSB-1:0], s_axil_araddr[BYTE_LSB-1:0]};

endmodule
