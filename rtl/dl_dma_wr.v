`include "dl_defs.vh"

// DMA write engine
//
// Write commands from dl_tile (source 0) and dl_cmpl (source 1) are taken one
// at a time, round robin, and cut into bursts. Each burst in the window gets
// one of 8 IDs and an AW, and every burst, issued or refused, queues its beat
// count so that the W side moves or drops exactly that many beats of the
// source in command order. A command reports once all of its B responses are
// back, in whatever order they come, with the span of beats that were not
// written and the tag its source gave it.
module dl_dma_wr (
    input wire clk,
    input wire rst_n,

    // Commands, one lane per source
    input wire [`DL_WR_SRC_N-1:0] wrc_valid,
    output wire [`DL_WR_SRC_N-1:0] wrc_ready,
    input wire [2*`DL_ADDR_W-1:0] wrc_addr,
    input wire [2*`DL_BEATS_W-1:0] wrc_beats,
    input wire [2*`DL_JOB_W-1:0] wrc_job,
    input wire [2*`DL_ADDR_W-1:0] wrc_win_base,
    input wire [2*`DL_ADDR_W-1:0] wrc_win_limit,
    input wire [2*`DL_WR_TAG_W-1:0] wrc_tag,

    // Data, one lane per source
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
    input wire [`DL_NJOBS-1:0] job_killed,

    // AXI4 write channels
    output wire [`DL_AXI_ID_W-1:0] m_axi_awid,
    output wire [`DL_ADDR_W-1:0] m_axi_awaddr,
    output wire [`DL_AXI_LEN_W-1:0] m_axi_awlen,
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

    output wire idle
);

  localparam CMD_N = 16;
  localparam CMD_W = 4;
  localparam ID_N = 8;
  localparam ID_W = 3;
  localparam WQ_N = 16;
  localparam WQ_W = 4;


  // Command table
  reg [CMD_N-1:0] cmd_valid_reg;
  reg [CMD_N-1:0] cmd_cut_done_reg;
  reg [CMD_N-1:0] cmd_error_reg;
  reg [CMD_N-1:0] cmd_lost_reg;
  reg [CMD_N-1:0] cmd_err_window_reg;
  reg [CMD_N-1:0] cmd_src_reg;
  reg [CMD_N-1:0] cmd_killed_reg;
  reg [`DL_JOB_W-1:0] cmd_job_reg[0:CMD_N-1];
  reg [`DL_ADDR_W-1:0] cmd_err_addr_reg[0:CMD_N-1];
  reg [`DL_BEATS_W-1:0] cmd_err_first_reg[0:CMD_N-1];
  reg [`DL_BEATS_W-1:0] cmd_err_end_reg[0:CMD_N-1];
  reg [`DL_WR_TAG_W-1:0] cmd_tag_reg[0:CMD_N-1];
  reg [ID_W:0] cmd_count_reg[0:CMD_N-1];

  // Per-ID state
  reg [ID_N-1:0] id_busy_reg;
  reg [CMD_W-1:0] id_cmd_reg[0:ID_N-1];
  reg [`DL_ADDR_W-1:0] id_addr_reg[0:ID_N-1];
  reg [`DL_BEATS_W-1:0] id_offset_reg[0:ID_N-1];
  reg [`DL_BURST_LEN_W-1:0] id_len_reg[0:ID_N-1];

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

  // Command intake
  // The source is picked by a grant register, so neither ready looks at a
  // valid. The grant moves to a source that waits while the other does not,
  // which alternates two busy sources and lets a lone one load back to back.
  // A source that starts to wait while the grant sits on the other side
  // loads one cycle later.
  wire cut_cmd_ready;
  reg  grant_src1_reg;

  wire take_ok = cut_cmd_ready && cmd_free_found;
  wire pick_src1 = grant_src1_reg;
  wire load = take_ok && (pick_src1 ? wrc_valid[1] : wrc_valid[0]);
  wire load_src = pick_src1;

  assign wrc_ready[0] = take_ok && !pick_src1;
  assign wrc_ready[1] = take_ok && pick_src1;

  wire src0_waits = wrc_valid[0] && !wrc_ready[0];
  wire src1_waits = wrc_valid[1] && !wrc_ready[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_src1_reg <= 1'b0;
    end else if (src0_waits != src1_waits) begin
      grant_src1_reg <= src1_waits;
    end
  end

  wire [`DL_ADDR_W-1:0] load_addr = load_src ? wrc_addr[`DL_ADDR_W+:`DL_ADDR_W] : wrc_addr[0+:`DL_ADDR_W];
  wire [`DL_BEATS_W-1:0] load_beats = load_src ? wrc_beats[`DL_BEATS_W+:`DL_BEATS_W] :
      wrc_beats[0+:`DL_BEATS_W];
  wire [`DL_JOB_W-1:0] load_job = load_src ? wrc_job[`DL_JOB_W+:`DL_JOB_W] : wrc_job[0+:`DL_JOB_W];
  wire [`DL_ADDR_W-1:0] load_win_base = load_src ? wrc_win_base[`DL_ADDR_W+:`DL_ADDR_W] :
      wrc_win_base[0+:`DL_ADDR_W];
  wire [`DL_ADDR_W-1:0] load_win_limit = load_src ? wrc_win_limit[`DL_ADDR_W+:`DL_ADDR_W] :
      wrc_win_limit[0+:`DL_ADDR_W];
  wire [`DL_WR_TAG_W-1:0] load_tag = load_src ? wrc_tag[`DL_WR_TAG_W+:`DL_WR_TAG_W] :
      wrc_tag[0+:`DL_WR_TAG_W];

  // A dl_tile command offered after its job's kill has landed is loaded as
  // killed, from the killed-job marks of the read engine. Completion records
  // of a killed job must still be written, so source 1 is never killed.
  wire load_killed = !load_src &&
      (job_killed[load_job] || (kill_valid && (kill_job == load_job)));

  // Cutter
  wire burst_valid;
  wire burst_ready;
  wire [`DL_ADDR_W-1:0] burst_addr;
  wire [`DL_BURST_LEN_W-1:0] burst_len;
  wire [`DL_BEATS_W-1:0] burst_offset;
  wire burst_last;
  wire burst_in_window;
  wire [CMD_W-1:0] burst_tag;

  dl_dma_cut #(
      .TAG_W(CMD_W)
  ) u_cut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(load),
      .cmd_ready(cut_cmd_ready),
      .cmd_addr(load_addr),
      .cmd_beats(load_beats),
      .cmd_win_base(load_win_base),
      .cmd_win_limit(load_win_limit),
      .cmd_tag(cmd_free_index),
      .burst_valid(burst_valid),
      .burst_ready(burst_ready),
      .burst_addr(burst_addr),
      .burst_len(burst_len),
      .burst_offset(burst_offset),
      .burst_last(burst_last),
      .burst_in_window(burst_in_window),
      .burst_tag(burst_tag)
  );

  // W queue of burst lengths
  reg [WQ_W:0] wq_count_reg;
  reg [WQ_W-1:0] wq_head_reg;
  reg [WQ_W-1:0] wq_tail_reg;
  reg [WQ_N-1:0] wq_src_reg;
  reg [WQ_N-1:0] wq_drop_reg;
  reg [`DL_BURST_LEN_W-1:0] wq_len_reg[0:WQ_N-1];

  wire wq_full = (wq_count_reg == WQ_N);

  // Issue, refuse or drop
  reg aw_valid_reg;
  reg [ID_W-1:0] aw_id_reg;
  reg [`DL_ADDR_W-1:0] aw_addr_reg;
  reg [`DL_BURST_LEN_W-1:0] aw_len_reg;

  // A burst of a killed command is dropped like a refused one, without an
  // error, and its beats are still taken from the source. Bursts whose AW
  // has gone finish normally.
  wire aw_free = !aw_valid_reg || m_axi_awready;
  wire burst_src = cmd_src_reg[burst_tag];
  wire [`DL_JOB_W-1:0] burst_job = cmd_job_reg[burst_tag];
  wire burst_dead = !burst_src &&
      (cmd_killed_reg[burst_tag] || (kill_valid && (kill_job == burst_job)));
  wire drop = burst_valid && (burst_dead || !burst_in_window) && !wq_full;
  wire refuse = drop && !burst_dead;
  wire issue = burst_valid && burst_in_window && !burst_dead && !wq_full && aw_free &&
      id_free_found;
  wire wq_push = drop || issue;

  assign burst_ready = drop || issue;

  // B capture
  reg b_valid_reg;
  reg [`DL_AXI_ID_W-1:0] b_id_reg;
  reg [`DL_AXI_RESP_W-1:0] b_resp_reg;
  reg b_ready_reg;

  wire [ID_W-1:0] b_id = b_id_reg[ID_W-1:0];
  wire b_known = b_valid_reg && id_busy_reg[b_id];
  wire [CMD_W-1:0] b_cmd = id_cmd_reg[b_id];
  wire b_bad = b_resp_reg[1];
  wire b_fail = b_known && b_bad;

  // Lost beats of a command are kept as one span from the first lost beat to
  // the end of the last lost burst. A beat is lost when its burst failed, was
  // refused or was dropped after a kill. A dropped burst has no error, but
  // dl_tile must still not count the tiles it carries. A response and a drop
  // can hit the same command in one cycle.
  wire [`DL_BEATS_W-1:0] b_first = id_offset_reg[b_id];
  wire [`DL_BEATS_W-1:0] b_end = id_offset_reg[b_id] + {{(`DL_BEATS_W - 4) {1'b0}}, id_len_reg[b_id]} +
      1'b1;
  wire [`DL_BEATS_W-1:0] drop_first = burst_offset;
  wire [`DL_BEATS_W-1:0] drop_end = burst_offset + {{(`DL_BEATS_W - 4) {1'b0}}, burst_len} + 1'b1;
  wire fail_both = b_fail && drop && (b_cmd == burst_tag);
  wire [`DL_BEATS_W-1:0] b_span_first = (fail_both && (drop_first < b_first)) ? drop_first : b_first;
  wire [`DL_BEATS_W-1:0] b_span_end = (fail_both && (drop_end > b_end)) ? drop_end : b_end;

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
      cmd_error_reg <= {CMD_N{1'b0}};
      cmd_err_window_reg <= {CMD_N{1'b0}};
      cmd_lost_reg <= {CMD_N{1'b0}};
      cmd_killed_reg <= {CMD_N{1'b0}};
      for (i = 0; i < CMD_N; i = i + 1) begin
        cmd_count_reg[i] <= {(ID_W + 1) {1'b0}};
      end
    end else begin
      for (i = 0; i < CMD_N; i = i + 1) begin
        if (load && (cmd_free_index == i[CMD_W-1:0])) begin
          cmd_valid_reg[i] <= 1'b1;
          cmd_killed_reg[i] <= load_killed;
          cmd_cut_done_reg[i] <= 1'b0;
          cmd_error_reg[i] <= 1'b0;
          cmd_err_window_reg[i] <= 1'b0;
          cmd_lost_reg[i] <= 1'b0;
          cmd_err_first_reg[i] <= {`DL_BEATS_W{1'b0}};
          cmd_err_end_reg[i] <= {`DL_BEATS_W{1'b0}};
          cmd_count_reg[i] <= {(ID_W + 1) {1'b0}};
        end else if (cmd_valid_reg[i]) begin
          if (kill_valid && (kill_job == cmd_job_reg[i]) && !cmd_src_reg[i]) begin
            cmd_killed_reg[i] <= 1'b1;
          end

          if (burst_ready && burst_last && (burst_tag == i[CMD_W-1:0])) begin
            cmd_cut_done_reg[i] <= 1'b1;
          end

          if (issue && (burst_tag == i[CMD_W-1:0]) && !(b_known && (b_cmd == i[CMD_W-1:0]))) begin
            cmd_count_reg[i] <= cmd_count_reg[i] + 1'b1;
          end else if (!(issue && (burst_tag == i[CMD_W-1:0])) && b_known && (b_cmd == i[CMD_W-1:0])) begin
            cmd_count_reg[i] <= cmd_count_reg[i] - 1'b1;
          end

          if (b_fail && (b_cmd == i[CMD_W-1:0])) begin
            cmd_lost_reg[i] <= 1'b1;
            if (!cmd_lost_reg[i] || (b_span_first < cmd_err_first_reg[i])) begin
              cmd_err_first_reg[i] <= b_span_first;
            end
            if (!cmd_lost_reg[i] || (b_span_end > cmd_err_end_reg[i])) begin
              cmd_err_end_reg[i] <= b_span_end;
            end
          end else if (drop && (burst_tag == i[CMD_W-1:0])) begin
            cmd_lost_reg[i] <= 1'b1;
            if (!cmd_lost_reg[i] || (drop_first < cmd_err_first_reg[i])) begin
              cmd_err_first_reg[i] <= drop_first;
            end
            if (!cmd_lost_reg[i] || (drop_end > cmd_err_end_reg[i])) begin
              cmd_err_end_reg[i] <= drop_end;
            end
          end

          // First error wins
          if (!cmd_error_reg[i]) begin
            if (b_known && b_bad && (b_cmd == i[CMD_W-1:0])) begin
              cmd_error_reg[i] <= 1'b1;
              cmd_err_addr_reg[i] <= id_addr_reg[b_id];
            end else if (refuse && (burst_tag == i[CMD_W-1:0])) begin
              cmd_error_reg[i] <= 1'b1;
              cmd_err_window_reg[i] <= 1'b1;
              cmd_err_addr_reg[i] <= burst_addr;
            end
          end

          if (report_found && (report_index == i[CMD_W-1:0])) begin
            cmd_valid_reg[i] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cmd_src_reg[cmd_free_index] <= load_src;
      cmd_job_reg[cmd_free_index] <= load_job;
      cmd_tag_reg[cmd_free_index] <= load_tag;
      cmd_err_addr_reg[cmd_free_index] <= {`DL_ADDR_W{1'b0}};
    end
  end

  // AW channel
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_free) begin
      aw_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      aw_id_reg   <= id_free_index;
      aw_addr_reg <= burst_addr;
      aw_len_reg  <= burst_len;
    end
  end

  // ID table
  always @(posedge clk) begin : id_update
    integer i;
    if (!rst_n) begin
      id_busy_reg <= {ID_N{1'b0}};
    end else begin
      for (i = 0; i < ID_N; i = i + 1) begin
        if (issue && (id_free_index == i[ID_W-1:0])) begin
          id_busy_reg[i] <= 1'b1;
        end else if (b_known && (b_id == i[ID_W-1:0])) begin
          id_busy_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      id_cmd_reg[id_free_index] <= burst_tag;
      id_addr_reg[id_free_index] <= burst_addr;
      id_offset_reg[id_free_index] <= burst_offset;
      id_len_reg[id_free_index] <= burst_len;
    end
  end

  // W side
  wire wq_active = (wq_count_reg != 0);
  wire w_src = wq_src_reg[wq_head_reg];
  wire w_drop = wq_drop_reg[wq_head_reg];
  wire [`DL_BURST_LEN_W-1:0] w_len = wq_len_reg[wq_head_reg];
  reg [`DL_BURST_LEN_W-1:0] w_beat_reg;

  // W output stage and skid register
  // A beat is taken from its source only while the skid register is empty,
  // so wrd_ready comes from flops and never from WREADY. A beat taken while
  // the output stage is held waits in the skid register, which keeps the W
  // channel at one beat per cycle.
  reg w_valid_reg;
  reg [`DL_DATA_W-1:0] w_data_reg;
  reg [`DL_STRB_W-1:0] w_strb_reg;
  reg w_last_reg;
  reg skid_valid_reg;
  reg [`DL_DATA_W-1:0] skid_data_reg;
  reg [`DL_STRB_W-1:0] skid_strb_reg;
  reg skid_last_reg;

  wire w_out_free = !w_valid_reg || m_axi_wready;
  wire w_room = !skid_valid_reg;
  wire w_in_valid = w_src ? wrd_valid[1] : wrd_valid[0];

  // The memory sees the beats of a burst only after its AW handshake, so we
  // hold an issued burst until AW has gone. Refused bursts need no AW.
  reg [ID_W:0] aw_lead_reg;
  wire w_allowed = w_drop || (aw_lead_reg != 0);
  wire w_take = wq_active && w_in_valid && w_allowed && (w_drop || w_room);
  wire w_send = w_take && !w_drop;
  wire w_end = w_take && (w_beat_reg == w_len);
  wire wq_pop = w_end;

  wire [`DL_DATA_W-1:0] w_in_data = w_src ? wrd_data[`DL_DATA_W+:`DL_DATA_W] : wrd_data[0+:`DL_DATA_W];
  wire [`DL_STRB_W-1:0] w_in_strb = w_src ? wrd_strb[`DL_STRB_W+:`DL_STRB_W] : wrd_strb[0+:`DL_STRB_W];
  wire w_in_last = (w_beat_reg == w_len);

  assign wrd_ready[0] = wq_active && !w_src && w_allowed && (w_drop || w_room);
  assign wrd_ready[1] = wq_active && w_src && w_allowed && (w_drop || w_room);

  wire aw_done = aw_valid_reg && m_axi_awready;
  wire w_burst_sent = wq_pop && !w_drop;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lead_reg <= {(ID_W + 1) {1'b0}};
    end else if (aw_done && !w_burst_sent) begin
      aw_lead_reg <= aw_lead_reg + 1'b1;
    end else if (!aw_done && w_burst_sent) begin
      aw_lead_reg <= aw_lead_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_count_reg <= {(WQ_W + 1) {1'b0}};
      wq_head_reg  <= {WQ_W{1'b0}};
      wq_tail_reg  <= {WQ_W{1'b0}};
      w_beat_reg   <= {`DL_BURST_LEN_W{1'b0}};
    end else begin
      if (wq_push) begin
        wq_tail_reg <= wq_tail_reg + 1'b1;
      end

      if (wq_pop) begin
        wq_head_reg <= wq_head_reg + 1'b1;
      end

      if (wq_push && !wq_pop) begin
        wq_count_reg <= wq_count_reg + 1'b1;
      end else if (!wq_push && wq_pop) begin
        wq_count_reg <= wq_count_reg - 1'b1;
      end

      if (w_end) begin
        w_beat_reg <= {`DL_BURST_LEN_W{1'b0}};
      end else if (w_take) begin
        w_beat_reg <= w_beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wq_push) begin
      wq_src_reg[wq_tail_reg]  <= burst_src;
      wq_drop_reg[wq_tail_reg] <= drop;
      wq_len_reg[wq_tail_reg]  <= burst_len;
    end
  end

  // The skid register fills only behind a held output stage, and the output
  // stage takes it ahead of any new beat. WLAST and its skid copy are control
  // bits, so they are reset even though a valid qualifies them.
  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_last_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      skid_last_reg <= 1'b0;
    end else if (w_out_free) begin
      if (skid_valid_reg) begin
        w_valid_reg <= 1'b1;
        w_last_reg <= skid_last_reg;
        skid_valid_reg <= 1'b0;
      end else begin
        w_valid_reg <= w_send;
        if (w_send) begin
          w_last_reg <= w_in_last;
        end
      end
    end else if (w_send) begin
      skid_valid_reg <= 1'b1;
      skid_last_reg  <= w_in_last;
    end
  end

  always @(posedge clk) begin
    if (w_out_free) begin
      if (skid_valid_reg) begin
        w_data_reg <= skid_data_reg;
        w_strb_reg <= skid_strb_reg;
      end else if (w_send) begin
        w_data_reg <= w_in_data;
        w_strb_reg <= w_in_strb;
      end
    end else if (w_send) begin
      skid_data_reg <= w_in_data;
      skid_strb_reg <= w_in_strb;
    end
  end

  // B channel
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_ready_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid && b_ready_reg;
      b_ready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid && b_ready_reg) begin
      b_id_reg   <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  // Write status out
  reg wrs_valid_reg;
  reg wrs_src_reg;
  reg [`DL_JOB_W-1:0] wrs_job_reg;
  reg wrs_error_reg;
  reg [`DL_ADDR_W-1:0] wrs_err_addr_reg;
  reg wrs_err_window_reg;
  reg [`DL_BEATS_W-1:0] wrs_err_first_reg;
  reg [`DL_BEATS_W-1:0] wrs_err_end_reg;
  reg [`DL_WR_TAG_W-1:0] wrs_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wrs_valid_reg <= 1'b0;
    end else begin
      wrs_valid_reg <= report_found;
    end
  end

  always @(posedge clk) begin
    if (report_found) begin
      wrs_src_reg <= cmd_src_reg[report_index];
      wrs_job_reg <= cmd_job_reg[report_index];
      wrs_error_reg <= cmd_error_reg[report_index];
      wrs_err_addr_reg <= cmd_err_addr_reg[report_index];
      wrs_err_window_reg <= cmd_err_window_reg[report_index];
      wrs_err_first_reg <= cmd_err_first_reg[report_index];
      wrs_err_end_reg <= cmd_err_end_reg[report_index];
      wrs_tag_reg <= cmd_tag_reg[report_index];
    end
  end

  wire unused_bits = &{1'b0, b_id_reg[`DL_AXI_ID_W-1:ID_W], b_resp_reg[0]};

  assign wrs_valid = wrs_valid_reg;
  assign wrs_src = wrs_src_reg;
  assign wrs_job = wrs_job_reg;
  assign wrs_error = wrs_error_reg;
  assign wrs_err_addr = wrs_err_addr_reg;
  assign wrs_err_window = wrs_err_window_reg;
  assign wrs_err_first = wrs_err_first_reg;
  assign wrs_err_end = wrs_err_end_reg;
  assign wrs_tag = wrs_tag_reg;

  assign m_axi_awid = {{(`DL_AXI_ID_W - ID_W) {1'b0}}, aw_id_reg};
  assign m_axi_awaddr = aw_addr_reg;
  assign m_axi_awlen = {{(`DL_AXI_LEN_W - `DL_BURST_LEN_W) {1'b0}}, aw_len_reg};
  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_wstrb = w_strb_reg;
  assign m_axi_wlast = w_last_reg;
  assign m_axi_wvalid = w_valid_reg;
  assign m_axi_bready = b_ready_reg;

  assign idle = !(|cmd_valid_reg) && !aw_valid_reg && !w_valid_reg && !skid_valid_reg && !wq_active &&
      !b_valid_reg;

endmodule
