`include "dl_defs.vh"

// DMA read engine
//
// Read commands from dl_jobq and dl_tile are held in a command table and cut
// into bursts by three cutters: urgent dl_jobq commands, other dl_jobq
// commands and IQ commands, in that order of priority on the AR channel. Every burst takes one of 16 IDs, and R
// beats are routed by ID, so bursts may return interleaved. A command reports
// its status once its last burst has returned. A killed command issues no
// further bursts and its data is dropped, but it still reports once drained, so
// the issuer can count its reads home.
module dl_dma_rd (
    input wire clk,
    input wire rst_n,

    // Commands from dl_jobq
    input wire rdc_valid,
    output wire rdc_ready,
    input wire [`DL_ADDR_W-1:0] rdc_addr,
    input wire [`DL_BEATS_W-1:0] rdc_beats,
    input wire [`DL_DEST_W-1:0] rdc_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rdc_dest_index,
    input wire [`DL_JOB_W-1:0] rdc_job,
    input wire rdc_urgent,
    input wire [`DL_ADDR_W-1:0] rdc_win_base,
    input wire [`DL_ADDR_W-1:0] rdc_win_limit,

    // IQ commands from dl_tile
    input wire irc_valid,
    output wire irc_ready,
    input wire [`DL_ADDR_W-1:0] irc_addr,
    input wire [`DL_BEATS_W-1:0] irc_beats,
    input wire [`DL_DEST_INDEX_W-1:0] irc_dest_index,
    input wire [`DL_JOB_W-1:0] irc_job,
    input wire [`DL_ADDR_W-1:0] irc_win_base,
    input wire [`DL_ADDR_W-1:0] irc_win_limit,

    // Read data
    output wire rdd_valid,
    output wire [`DL_DEST_W-1:0] rdd_dest,
    output wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    output wire [`DL_BEATS_W-1:0] rdd_beat,
    output wire [`DL_DATA_W-1:0] rdd_data,
    output wire [`DL_JOB_W-1:0] rdd_job,

    // Read status
    output wire rds_valid,
    output wire [`DL_JOB_W-1:0] rds_job,
    output wire [`DL_DEST_W-1:0] rds_dest,
    output wire [`DL_DEST_INDEX_W-1:0] rds_dest_index,
    output wire rds_error,
    output wire [`DL_ADDR_W-1:0] rds_err_addr,
    output wire rds_err_window,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,
    output wire [`DL_NJOBS-1:0] job_killed,

    // AXI4 read channels
    output wire [`DL_AXI_ID_W-1:0] m_axi_arid,
    output wire [`DL_ADDR_W-1:0] m_axi_araddr,
    output wire [`DL_AXI_LEN_W-1:0] m_axi_arlen,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`DL_AXI_ID_W-1:0] m_axi_rid,
    input wire [`DL_DATA_W-1:0] m_axi_rdata,
    input wire [`DL_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready,

    output wire idle
);

  localparam CMD_N = 32;
  localparam CMD_W = $clog2(CMD_N);
  localparam ID_W = `DL_AXI_ID_W - 1;
  localparam ID_N = 1 << ID_W;
  localparam COUNT_W = ID_W + 1;
  localparam BEAT_PAD_W = `DL_BEATS_W - `DL_BURST_LEN_W;
  localparam ID_PAD_W = `DL_AXI_ID_W - ID_W;
  // SLVERR and DECERR both have the upper response bit set
  localparam RESP_ERROR_BIT = 1;

  // Command table
  reg [CMD_N-1:0] cmd_valid_reg;
  reg [CMD_N-1:0] cmd_cut_done_reg;
  reg [CMD_N-1:0] cmd_killed_reg;
  reg [CMD_N-1:0] cmd_error_reg;
  reg [CMD_N-1:0] cmd_err_window_reg;
  reg [`DL_JOB_W-1:0] cmd_job_reg[0:CMD_N-1];
  reg [`DL_DEST_W-1:0] cmd_dest_reg[0:CMD_N-1];
  reg [`DL_DEST_INDEX_W-1:0] cmd_index_reg[0:CMD_N-1];
  reg [`DL_ADDR_W-1:0] cmd_err_addr_reg[0:CMD_N-1];
  reg [COUNT_W-1:0] cmd_count_reg[0:CMD_N-1];

  // Per-ID burst state
  reg [ID_N-1:0] id_busy_reg;
  reg [ID_N-1:0] id_error_reg;
  reg [ID_N-1:0] id_killed_reg;
  reg [CMD_W-1:0] id_cmd_reg[0:ID_N-1];
  reg [`DL_JOB_W-1:0] id_job_reg[0:ID_N-1];
  reg [`DL_DEST_W-1:0] id_dest_reg[0:ID_N-1];
  reg [`DL_DEST_INDEX_W-1:0] id_index_reg[0:ID_N-1];
  reg [`DL_BEATS_W-1:0] id_offset_reg[0:ID_N-1];
  reg [`DL_BURST_LEN_W-1:0] id_count_reg[0:ID_N-1];
  reg [`DL_ADDR_W-1:0] id_addr_reg[0:ID_N-1];

  // Free command entry and free ID
  wire cmd_free_found;
  wire [CMD_W-1:0] cmd_free_index;
  wire id_free_found;
  wire [ID_W-1:0] id_free_index;

  dl_dma_pick #(
      .N(CMD_N),
      .W(CMD_W)
  ) u_free_command (
      .busy (cmd_valid_reg),
      .found(cmd_free_found),
      .index(cmd_free_index)
  );

  dl_dma_pick #(
      .N(ID_N),
      .W(ID_W)
  ) u_free_id (
      .busy (id_busy_reg),
      .found(id_free_found),
      .index(id_free_index)
  );

  // The kill broadcast is registered here in the same cycle as in dl_dma,
  // so it lands in both together and reaches no output without a flop.
  reg kill_valid_reg;
  reg [`DL_JOB_W-1:0] kill_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid_reg <= 1'b0;
    end else begin
      kill_valid_reg <= kill_valid;
    end
  end

  always @(posedge clk) begin
    kill_job_reg <= kill_job;
  end

  // Command intake
  //
  // One command loads per cycle, from dl_jobq or from dl_tile as a grant
  // register says, so neither ready looks at a request. The grant for the
  // next cycle goes to an urgent dl_jobq command first, then to the side that
  // did not load last when both wait, else to the one side that waits. A
  // dl_jobq command needs room in both of its queues, because its ready must
  // not depend on its urgent flag.
  wire urgent_cmd_ready;
  wire jobq_cmd_ready;
  wire iq_cmd_ready;
  reg  prefer_irc_reg;
  reg  grant_irc_reg;

  wire rdc_ok = !grant_irc_reg && cmd_free_found && urgent_cmd_ready && jobq_cmd_ready;
  wire irc_ok = grant_irc_reg && cmd_free_found && iq_cmd_ready;
  wire load_rdc = rdc_valid && rdc_ok;
  wire load_urgent = load_rdc && rdc_urgent;
  wire load_rdc_normal = load_rdc && !rdc_urgent;
  wire load_irc = irc_valid && irc_ok;
  wire load_any = load_rdc || load_irc;

  assign rdc_ready = rdc_ok;
  assign irc_ready = irc_ok;

  wire rdc_waits = rdc_valid && !load_rdc && urgent_cmd_ready && jobq_cmd_ready;
  wire irc_waits = irc_valid && !load_irc && iq_cmd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_irc_reg <= 1'b0;
    end else if (rdc_waits && rdc_urgent) begin
      grant_irc_reg <= 1'b0;
    end else if (rdc_waits && irc_waits) begin
      grant_irc_reg <= prefer_irc_reg;
    end else if (rdc_waits || irc_waits) begin
      grant_irc_reg <= irc_waits;
    end
  end

  // Killed job numbers
  // dl_jobq and dl_tile may keep offering a command of a job after its kill
  // has landed, so we keep a killed bit per job number and load such a
  // command as killed. The write engine uses the same bits. A bit clears when
  // the number's next descriptor fetch is loaded, which happens only after
  // every read and every dl_tile write of the old job has reported.
  reg [`DL_NJOBS-1:0] job_killed_reg;
  wire rdc_job_killed = job_killed_reg[rdc_job];
  wire irc_job_killed = job_killed_reg[irc_job];
  wire load_desc = (load_urgent || load_rdc_normal) && (rdc_dest == `DL_RD_DESC);

  always @(posedge clk) begin : job_kill_marks
    integer j;
    if (!rst_n) begin
      job_killed_reg <= {`DL_NJOBS{1'b0}};
    end else begin
      for (j = 0; j < `DL_NJOBS; j = j + 1) begin
        if (kill_valid_reg && (kill_job_reg == j[`DL_JOB_W-1:0])) begin
          job_killed_reg[j] <= 1'b1;
        end else if (load_desc && (rdc_job == j[`DL_JOB_W-1:0])) begin
          job_killed_reg[j] <= 1'b0;
        end
      end
    end
  end

  // A load comes from the granted side, so the fields follow the grant
  wire [`DL_JOB_W-1:0] load_job = grant_irc_reg ? irc_job : rdc_job;
  wire load_job_killed = grant_irc_reg ? irc_job_killed : (rdc_job_killed && !load_desc);
  wire [`DL_DEST_W-1:0] load_dest = grant_irc_reg ? `DL_RD_IQ : rdc_dest;
  wire [`DL_DEST_INDEX_W-1:0] load_index = grant_irc_reg ? irc_dest_index : rdc_dest_index;

  // Cutters
  wire urgent_valid;
  wire urgent_ready;
  wire [`DL_ADDR_W-1:0] urgent_addr;
  wire [`DL_BURST_LEN_W-1:0] urgent_len;
  wire [`DL_BEATS_W-1:0] urgent_offset;
  wire urgent_last;
  wire urgent_in_window;
  wire [CMD_W-1:0] urgent_tag;

  wire jobq_valid;
  wire jobq_ready;
  wire [`DL_ADDR_W-1:0] jobq_addr;
  wire [`DL_BURST_LEN_W-1:0] jobq_len;
  wire [`DL_BEATS_W-1:0] jobq_offset;
  wire jobq_last;
  wire jobq_in_window;
  wire [CMD_W-1:0] jobq_tag;

  wire iq_valid;
  wire iq_ready;
  wire [`DL_ADDR_W-1:0] iq_addr;
  wire [`DL_BURST_LEN_W-1:0] iq_len;
  wire [`DL_BEATS_W-1:0] iq_offset;
  wire iq_last;
  wire iq_in_window;
  wire [CMD_W-1:0] iq_tag;

  dl_dma_cut #(
      .TAG_W(CMD_W)
  ) u_cut_urgent (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(load_urgent),
      .cmd_ready(urgent_cmd_ready),
      .cmd_addr(rdc_addr),
      .cmd_beats(rdc_beats),
      .cmd_win_base(rdc_win_base),
      .cmd_win_limit(rdc_win_limit),
      .cmd_tag(cmd_free_index),
      .burst_valid(urgent_valid),
      .burst_ready(urgent_ready),
      .burst_addr(urgent_addr),
      .burst_len(urgent_len),
      .burst_offset(urgent_offset),
      .burst_last(urgent_last),
      .burst_in_window(urgent_in_window),
      .burst_tag(urgent_tag)
  );

  // H and noise reads of a cell must not wait behind a whole IQ tile, or
  // dl_chan runs out of H blocks, so they take their own cutter.
  dl_dma_cut #(
      .TAG_W(CMD_W)
  ) u_cut_jobq (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(load_rdc_normal),
      .cmd_ready(jobq_cmd_ready),
      .cmd_addr(rdc_addr),
      .cmd_beats(rdc_beats),
      .cmd_win_base(rdc_win_base),
      .cmd_win_limit(rdc_win_limit),
      .cmd_tag(cmd_free_index),
      .burst_valid(jobq_valid),
      .burst_ready(jobq_ready),
      .burst_addr(jobq_addr),
      .burst_len(jobq_len),
      .burst_offset(jobq_offset),
      .burst_last(jobq_last),
      .burst_in_window(jobq_in_window),
      .burst_tag(jobq_tag)
  );

  dl_dma_cut #(
      .TAG_W(CMD_W)
  ) u_cut_iq (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(load_irc),
      .cmd_ready(iq_cmd_ready),
      .cmd_addr(irc_addr),
      .cmd_beats(irc_beats),
      .cmd_win_base(irc_win_base),
      .cmd_win_limit(irc_win_limit),
      .cmd_tag(cmd_free_index),
      .burst_valid(iq_valid),
      .burst_ready(iq_ready),
      .burst_addr(iq_addr),
      .burst_len(iq_len),
      .burst_offset(iq_offset),
      .burst_last(iq_last),
      .burst_in_window(iq_in_window),
      .burst_tag(iq_tag)
  );

  // Issue or drop
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [`DL_ADDR_W-1:0] ar_addr_reg;
  reg [`DL_BURST_LEN_W-1:0] ar_len_reg;

  wire ar_free = !ar_valid_reg || m_axi_arready;

  wire urgent_dead = cmd_error_reg[urgent_tag] || cmd_killed_reg[urgent_tag] ||
      (kill_valid_reg && (kill_job_reg == cmd_job_reg[urgent_tag]));
  wire jobq_dead = cmd_error_reg[jobq_tag] || cmd_killed_reg[jobq_tag] ||
      (kill_valid_reg && (kill_job_reg == cmd_job_reg[jobq_tag]));
  wire iq_dead = cmd_error_reg[iq_tag] || cmd_killed_reg[iq_tag] ||
      (kill_valid_reg && (kill_job_reg == cmd_job_reg[iq_tag]));
  wire urgent_drop = urgent_dead || !urgent_in_window;
  wire jobq_drop = jobq_dead || !jobq_in_window;
  wire iq_drop = iq_dead || !iq_in_window;

  wire issue_ok = ar_free && id_free_found;
  wire urgent_want = urgent_valid && !urgent_drop;
  wire jobq_want = jobq_valid && !jobq_drop;
  wire urgent_issue = urgent_want && issue_ok;
  wire jobq_issue = jobq_want && issue_ok && !urgent_want;
  wire iq_issue = iq_valid && !iq_drop && issue_ok && !urgent_want && !jobq_want;

  assign urgent_ready = urgent_drop || urgent_issue;
  assign jobq_ready = jobq_drop || jobq_issue;
  assign iq_ready = iq_drop || iq_issue;

  wire urgent_take = urgent_valid && urgent_ready;
  wire jobq_take = jobq_valid && jobq_ready;
  wire iq_take = iq_valid && iq_ready;
  wire urgent_refused = urgent_valid && !urgent_dead && !urgent_in_window;
  wire jobq_refused = jobq_valid && !jobq_dead && !jobq_in_window;
  wire iq_refused = iq_valid && !iq_dead && !iq_in_window;

  wire issue = urgent_issue || jobq_issue || iq_issue;
  wire [CMD_W-1:0] issue_cmd = urgent_issue ? urgent_tag : jobq_issue ? jobq_tag : iq_tag;
  wire [`DL_ADDR_W-1:0] issue_addr = urgent_issue ? urgent_addr : jobq_issue ? jobq_addr : iq_addr;
  wire [`DL_BURST_LEN_W-1:0] issue_len = urgent_issue ? urgent_len : jobq_issue ? jobq_len : iq_len;
  wire [`DL_BEATS_W-1:0] issue_offset = urgent_issue ? urgent_offset :
      jobq_issue ? jobq_offset : iq_offset;

  // R capture
  reg r_valid_reg;
  reg [`DL_AXI_ID_W-1:0] r_id_reg;
  reg [`DL_DATA_W-1:0] r_data_reg;
  reg [`DL_AXI_RESP_W-1:0] r_resp_reg;
  reg r_last_reg;
  reg r_ready_reg;

  // R routing
  wire [ID_W-1:0] r_id = r_id_reg[ID_W-1:0];
  wire r_known = r_valid_reg && id_busy_reg[r_id];
  wire r_bad = r_resp_reg[RESP_ERROR_BIT];
  wire r_killed = id_killed_reg[r_id] || (kill_valid_reg && (kill_job_reg == id_job_reg[r_id]));
  wire r_deliver = r_known && !r_bad && !r_killed && !id_error_reg[r_id];
  wire r_first_error = r_known && r_bad && !r_killed && !id_error_reg[r_id];
  wire r_done = r_known && r_last_reg;
  wire [CMD_W-1:0] r_cmd = id_cmd_reg[r_id];
  wire [`DL_PAGE_BEAT_W-1:0] r_beat_in_page =
      id_addr_reg[r_id][`DL_PAGE_BEAT_W+`DL_BEAT_OFFSET_W-1:`DL_BEAT_OFFSET_W] +
      {{(`DL_PAGE_BEAT_W - `DL_BURST_LEN_W) {1'b0}}, id_count_reg[r_id]};
  wire [`DL_ADDR_W-1:0] r_err_addr = {
    id_addr_reg[r_id][`DL_ADDR_W-1:`DL_PAGE_BEAT_W+`DL_BEAT_OFFSET_W],
    r_beat_in_page,
    {`DL_BEAT_OFFSET_W{1'b0}}
  };

  // Status picker
  reg report_found;
  reg [CMD_W-1:0] report_index;
  always @(*) begin : pick_status
    integer i;
    report_found = 1'b0;
    report_index = {CMD_W{1'b0}};
    for (i = CMD_N - 1; i >= 0; i = i - 1) begin
      if (cmd_valid_reg[i] && cmd_cut_done_reg[i] && (cmd_count_reg[i] == 0)) begin
        report_found = 1'b1;
        report_index = i[CMD_W-1:0];
      end
    end
  end

  // Command table update
  always @(posedge clk) begin : command_update
    integer i;
    if (!rst_n) begin
      cmd_valid_reg <= {CMD_N{1'b0}};
      cmd_cut_done_reg <= {CMD_N{1'b0}};
      cmd_killed_reg <= {CMD_N{1'b0}};
      cmd_error_reg <= {CMD_N{1'b0}};
      cmd_err_window_reg <= {CMD_N{1'b0}};
      for (i = 0; i < CMD_N; i = i + 1) begin
        cmd_count_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < CMD_N; i = i + 1) begin
        if (load_any && (cmd_free_index == i[CMD_W-1:0])) begin
          cmd_valid_reg[i] <= 1'b1;
          cmd_cut_done_reg[i] <= 1'b0;
          cmd_killed_reg[i] <= load_job_killed || (kill_valid_reg && (kill_job_reg == load_job));
          cmd_error_reg[i] <= 1'b0;
          cmd_err_window_reg[i] <= 1'b0;
          cmd_count_reg[i] <= {COUNT_W{1'b0}};
        end else if (cmd_valid_reg[i]) begin
          if (kill_valid_reg && (kill_job_reg == cmd_job_reg[i])) begin
            cmd_killed_reg[i] <= 1'b1;
          end

          if ((urgent_take && urgent_last && (urgent_tag == i[CMD_W-1:0])) ||
              (jobq_take && jobq_last && (jobq_tag == i[CMD_W-1:0])) ||
              (iq_take && iq_last && (iq_tag == i[CMD_W-1:0]))) begin
            cmd_cut_done_reg[i] <= 1'b1;
          end

          if (issue && (issue_cmd == i[CMD_W-1:0]) && !(r_done && (r_cmd == i[CMD_W-1:0]))) begin
            cmd_count_reg[i] <= cmd_count_reg[i] + 1'b1;
          end else if (!(issue && (issue_cmd == i[CMD_W-1:0])) && r_done && (r_cmd == i[CMD_W-1:0])) begin
            cmd_count_reg[i] <= cmd_count_reg[i] - 1'b1;
          end

          // First error wins
          if (!cmd_error_reg[i]) begin
            if (r_first_error && (r_cmd == i[CMD_W-1:0])) begin
              cmd_error_reg[i] <= 1'b1;
              cmd_err_addr_reg[i] <= r_err_addr;
            end else if (urgent_refused && (urgent_tag == i[CMD_W-1:0])) begin
              cmd_error_reg[i] <= 1'b1;
              cmd_err_window_reg[i] <= 1'b1;
              cmd_err_addr_reg[i] <= urgent_addr;
            end else if (jobq_refused && (jobq_tag == i[CMD_W-1:0])) begin
              cmd_error_reg[i] <= 1'b1;
              cmd_err_window_reg[i] <= 1'b1;
              cmd_err_addr_reg[i] <= jobq_addr;
            end else if (iq_refused && (iq_tag == i[CMD_W-1:0])) begin
              cmd_error_reg[i] <= 1'b1;
              cmd_err_window_reg[i] <= 1'b1;
              cmd_err_addr_reg[i] <= iq_addr;
            end
          end

          if (report_found && (report_index == i[CMD_W-1:0])) begin
            cmd_valid_reg[i] <= 1'b0;
          end
        end

        // Cleared while free rather than on the load, which arrives late
        if (!cmd_valid_reg[i]) begin
          cmd_err_addr_reg[i] <= {`DL_ADDR_W{1'b0}};
        end
      end
    end
  end

  // The free entry takes the granted side's fields in every cycle, so the
  // write does not wait for the command's valid. Nothing reads a free entry.
  always @(posedge clk) begin
    if (cmd_free_found) begin
      cmd_job_reg[cmd_free_index]   <= load_job;
      cmd_dest_reg[cmd_free_index]  <= load_dest;
      cmd_index_reg[cmd_free_index] <= load_index;
    end
  end

  // AR channel
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_free) begin
      ar_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue && ar_free) begin
      ar_id_reg   <= id_free_index;
      ar_addr_reg <= issue_addr;
      ar_len_reg  <= issue_len;
    end
  end

  // ID table update
  always @(posedge clk) begin : id_update
    integer i;
    if (!rst_n) begin
      id_busy_reg   <= {ID_N{1'b0}};
      id_error_reg  <= {ID_N{1'b0}};
      id_killed_reg <= {ID_N{1'b0}};
    end else begin
      for (i = 0; i < ID_N; i = i + 1) begin
        if (issue && (id_free_index == i[ID_W-1:0])) begin
          id_busy_reg[i]   <= 1'b1;
          id_error_reg[i]  <= 1'b0;
          id_killed_reg[i] <= 1'b0;
        end else if (id_busy_reg[i]) begin
          if (kill_valid_reg && (kill_job_reg == id_job_reg[i])) begin
            id_killed_reg[i] <= 1'b1;
          end

          if (r_known && (r_id == i[ID_W-1:0])) begin
            if (r_bad) begin
              id_error_reg[i] <= 1'b1;
            end

            if (r_last_reg) begin
              id_busy_reg[i] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin : id_fields
    integer i;
    for (i = 0; i < ID_N; i = i + 1) begin
      if (issue && (id_free_index == i[ID_W-1:0])) begin
        id_cmd_reg[i] <= issue_cmd;
        id_job_reg[i] <= cmd_job_reg[issue_cmd];
        id_dest_reg[i] <= cmd_dest_reg[issue_cmd];
        id_index_reg[i] <= cmd_index_reg[issue_cmd];
        id_offset_reg[i] <= issue_offset;
        id_count_reg[i] <= {`DL_BURST_LEN_W{1'b0}};
        id_addr_reg[i] <= issue_addr;
      end else if (r_known && (r_id == i[ID_W-1:0])) begin
        id_count_reg[i] <= id_count_reg[i] + 1'b1;
      end
    end
  end

  // R channel
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_ready_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid && r_ready_reg;
      r_ready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && r_ready_reg) begin
      r_id_reg   <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_resp_reg <= m_axi_rresp;
      r_last_reg <= m_axi_rlast;
    end
  end

  // Read data out
  reg rdd_valid_reg;
  reg [`DL_DEST_W-1:0] rdd_dest_reg;
  reg [`DL_DEST_INDEX_W-1:0] rdd_index_reg;
  reg [`DL_BEATS_W-1:0] rdd_beat_reg;
  reg [`DL_DATA_W-1:0] rdd_data_reg;
  reg [`DL_JOB_W-1:0] rdd_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdd_valid_reg <= 1'b0;
    end else begin
      rdd_valid_reg <= r_deliver;
    end
  end

  always @(posedge clk) begin
    if (r_deliver) begin
      rdd_dest_reg  <= id_dest_reg[r_id];
      rdd_index_reg <= id_index_reg[r_id];
      rdd_beat_reg  <= id_offset_reg[r_id] + {{BEAT_PAD_W{1'b0}}, id_count_reg[r_id]};
      rdd_data_reg  <= r_data_reg;
      rdd_job_reg   <= id_job_reg[r_id];
    end
  end

  // Read status out
  reg rds_valid_reg;
  reg [`DL_JOB_W-1:0] rds_job_reg;
  reg [`DL_DEST_W-1:0] rds_dest_reg;
  reg [`DL_DEST_INDEX_W-1:0] rds_index_reg;
  reg rds_error_reg;
  reg [`DL_ADDR_W-1:0] rds_err_addr_reg;
  reg rds_err_window_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rds_valid_reg <= 1'b0;
    end else begin
      rds_valid_reg <= report_found;
    end
  end

  always @(posedge clk) begin
    if (report_found) begin
      rds_job_reg <= cmd_job_reg[report_index];
      rds_dest_reg <= cmd_dest_reg[report_index];
      rds_index_reg <= cmd_index_reg[report_index];
      rds_error_reg <= cmd_error_reg[report_index];
      rds_err_addr_reg <= cmd_err_addr_reg[report_index];
      rds_err_window_reg <= cmd_err_window_reg[report_index];
    end
  end

  // Arbitration between dl_tile and non-urgent dl_jobq commands
  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_irc_reg <= 1'b0;
    end else if (load_rdc_normal) begin
      prefer_irc_reg <= 1'b1;
    end else if (load_irc) begin
      prefer_irc_reg <= 1'b0;
    end
  end

  wire unused_r_bits = &{1'b0, r_id_reg[`DL_AXI_ID_W-1:ID_W], r_resp_reg[RESP_ERROR_BIT-1:0]};

  // Hide a beat of a job whose kill lands in this very cycle, so that no
  // reader sees one after the kill has landed here. A beat in the cycle of
  // the dl_jobq pulse itself still goes out, and its reader discards it with
  // the rest of the job.
  assign rdd_valid = rdd_valid_reg && !(kill_valid_reg && (kill_job_reg == rdd_job_reg));
  assign rdd_dest = rdd_dest_reg;
  assign rdd_dest_index = rdd_index_reg;
  assign rdd_beat = rdd_beat_reg;
  assign rdd_data = rdd_data_reg;
  assign rdd_job = rdd_job_reg;

  assign job_killed = job_killed_reg;

  assign rds_valid = rds_valid_reg;
  assign rds_job = rds_job_reg;
  assign rds_dest = rds_dest_reg;
  assign rds_dest_index = rds_index_reg;
  assign rds_error = rds_error_reg;
  assign rds_err_addr = rds_err_addr_reg;
  assign rds_err_window = rds_err_window_reg;

  assign m_axi_arid = {{ID_PAD_W{1'b0}}, ar_id_reg};
  assign m_axi_araddr = ar_addr_reg;
  assign m_axi_arlen = {{(`DL_AXI_LEN_W - `DL_BURST_LEN_W) {1'b0}}, ar_len_reg};
  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_rready = r_ready_reg;

  assign idle = !(|cmd_valid_reg) && !ar_valid_reg && !r_valid_reg;

endmodule
