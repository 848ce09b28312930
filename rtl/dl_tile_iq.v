`include "dl_defs.vh"

// IQ input slots and H store of dl_tile
//
// An admitted tile waits in a short queue for one of four IQ slots, and we
// issue its IQ read as soon as it holds one. Read beats land in the slot by their beat number, and once all of a
// tile's beats are in we stream it to dl_mf, tiles in admission order. The H
// store holds two channel blocks per cell, filled by the read engine at the
// entry named in the read's index while dl_chan reads the other with a fixed
// two-cycle latency. dl_jobq names the entry of each cell in use.
module dl_tile_iq (
    input wire clk,
    input wire rst_n,

    // Admission
    input wire adm_valid,
    output wire adm_ready,
    input wire [`DL_JOB_W-1:0] adm_job,
    input wire [`DL_CELL_W-1:0] adm_cell,
    input wire [`DL_ADDR_W-1:0] adm_iq_addr,
    input wire [`DL_BEATS_W-1:0] adm_beats,
    input wire [`DL_STREAMS_W-1:0] adm_streams,
    input wire [`DL_SYMBOLS_W-1:0] adm_symbols,
    input wire [`DL_TAG_W-1:0] adm_tag,
    input wire [`DL_ADDR_W-1:0] adm_win_base,
    input wire [`DL_ADDR_W-1:0] adm_win_limit,

    // IQ read commands
    output wire irc_valid,
    input wire irc_ready,
    output wire [`DL_ADDR_W-1:0] irc_addr,
    output wire [`DL_BEATS_W-1:0] irc_beats,
    output wire [`DL_DEST_INDEX_W-1:0] irc_dest_index,
    output wire [`DL_JOB_W-1:0] irc_job,
    output wire [`DL_CELL_W-1:0] irc_cell,
    output wire [`DL_ADDR_W-1:0] irc_win_base,
    output wire [`DL_ADDR_W-1:0] irc_win_limit,

    // Read data
    input wire rdd_valid,
    input wire [`DL_DEST_W-1:0] rdd_dest,
    input wire [`DL_DEST_INDEX_W-1:0] rdd_dest_index,
    input wire [`DL_BEATS_W-1:0] rdd_beat,
    input wire [`DL_DATA_W-1:0] rdd_data,
    input wire [`DL_JOB_W-1:0] rdd_job,

    input wire kill_valid,
    input wire [`DL_JOB_W-1:0] kill_job,

    // IQ to dl_mf
    output wire iq_valid,
    input wire iq_ready,
    output wire [`DL_DATA_W-1:0] iq_data,
    output wire iq_first,
    output wire iq_last,
    output wire [`DL_RE_W-1:0] iq_re,
    output wire iq_tile_last_re,
    output wire [`DL_JOB_W-1:0] iq_job,
    output wire [`DL_TAG_W-1:0] iq_tag,

    // H store read port
    input wire chan_h_rd,
    input wire [`DL_HENTRY_W-1:0] chan_h_entry,
    input wire [`DL_H_BEAT_W-1:0] chan_h_beat,
    output wire [`DL_DATA_W-1:0] chan_h_data,
    input wire [`DL_NCELLS-1:0] h_use_entry
);

  localparam SLOTS = 4;
  localparam SLOT_W = $clog2(SLOTS);
  localparam SLOT_BEATS = 384;
  localparam SLOT_ADDR_W = $clog2(SLOT_BEATS);
  localparam RE_PAD_W = SLOT_ADDR_W - `DL_RE_W;
  localparam BEAT_STREAMS = `DL_DATA_W / (2 * `DL_MF_IQ_W);
  localparam [`DL_STREAMS_W-1:0] NARROW_STREAMS = BEAT_STREAMS[`DL_STREAMS_W-1:0];
  localparam [`DL_RE_W-1:0] SYMBOL_RES = 12;
  localparam H_BEATS = 32;
  localparam H_BEAT_W = $clog2(H_BEATS);
  localparam H_ENTRIES = 2;
  localparam H_ENTRY_W = $clog2(H_ENTRIES);
  localparam H_DEPTH = `DL_NCELLS * H_ENTRIES * H_BEATS;
  localparam H_ADDR_W = $clog2(H_DEPTH);
  localparam OUT_N = 4;
  localparam OUT_W = $clog2(OUT_N);
  localparam WAIT_N = 4;
  localparam WAIT_W = $clog2(WAIT_N);

  // Kill, registered where it enters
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

  // Slot table
  reg [SLOTS-1:0] slot_busy_reg;
  reg [SLOTS-1:0] slot_killed_reg;
  reg [SLOTS-1:0] slot_wide_reg;
  reg [`DL_JOB_W-1:0] slot_job_reg[0:SLOTS-1];
  reg [`DL_TAG_W-1:0] slot_tag_reg[0:SLOTS-1];
  reg [`DL_BEATS_W-1:0] slot_beats_reg[0:SLOTS-1];
  reg [`DL_BEATS_W-1:0] slot_received_reg[0:SLOTS-1];
  reg [`DL_RE_W-1:0] slot_last_re_reg[0:SLOTS-1];

  // Admission order
  reg [SLOT_W-1:0] order_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] order_head_reg;
  reg [SLOT_W-1:0] order_tail_reg;

  // Free slot
  reg slot_free_found;
  reg [SLOT_W-1:0] slot_free_index;
  always @(*) begin : free_slot
    integer i;
    slot_free_found = 1'b0;
    slot_free_index = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_busy_reg[i]) begin
        slot_free_found = 1'b1;
        slot_free_index = i[SLOT_W-1:0];
      end
    end
  end

  // Admitted tiles waiting for a slot
  //
  // A tile is admitted before it holds a slot, so dl_chan can start its block
  // while the slots still hold earlier tiles. Without the queue a slot would
  // be held over the whole dl_chan latency of its block as well as the IQ read.
  reg [WAIT_W:0] wait_count_reg;
  reg [WAIT_W-1:0] wait_head_reg;
  reg [WAIT_W-1:0] wait_tail_reg;
  reg [WAIT_N-1:0] wait_killed_reg;
  reg [`DL_JOB_W-1:0] wait_job_reg[0:WAIT_N-1];
  reg [`DL_CELL_W-1:0] wait_cell_reg[0:WAIT_N-1];
  reg [`DL_ADDR_W-1:0] wait_iq_addr_reg[0:WAIT_N-1];
  reg [`DL_BEATS_W-1:0] wait_beats_reg[0:WAIT_N-1];
  reg [`DL_STREAMS_W-1:0] wait_streams_reg[0:WAIT_N-1];
  reg [`DL_SYMBOLS_W-1:0] wait_symbols_reg[0:WAIT_N-1];
  reg [`DL_TAG_W-1:0] wait_tag_reg[0:WAIT_N-1];
  reg [`DL_ADDR_W-1:0] wait_win_base_reg[0:WAIT_N-1];
  reg [`DL_ADDR_W-1:0] wait_win_limit_reg[0:WAIT_N-1];

  // IQ read command
  reg irc_valid_reg;
  reg [`DL_ADDR_W-1:0] irc_addr_reg;
  reg [`DL_BEATS_W-1:0] irc_beats_reg;
  reg [SLOT_W-1:0] irc_slot_reg;
  reg [`DL_JOB_W-1:0] irc_job_reg;
  reg [`DL_CELL_W-1:0] irc_cell_reg;
  reg [`DL_ADDR_W-1:0] irc_win_base_reg;
  reg [`DL_ADDR_W-1:0] irc_win_limit_reg;

  assign adm_ready = wait_count_reg < WAIT_N;
  wire admit = adm_valid && adm_ready;
  wire wait_present = wait_count_reg != 0;
  wire alloc = wait_present && slot_free_found && (!irc_valid_reg || irc_ready);
  wire [`DL_JOB_W-1:0] alloc_job = wait_job_reg[wait_head_reg];
  wire alloc_killed = wait_killed_reg[wait_head_reg] || (kill_valid_reg && (kill_job_reg == alloc_job));

  always @(posedge clk) begin : wait_update
    integer i;
    if (!rst_n) begin
      wait_count_reg  <= {(WAIT_W + 1) {1'b0}};
      wait_head_reg   <= {WAIT_W{1'b0}};
      wait_tail_reg   <= {WAIT_W{1'b0}};
      wait_killed_reg <= {WAIT_N{1'b0}};
    end else begin
      wait_count_reg <= wait_count_reg + {{WAIT_W{1'b0}}, admit} - {{WAIT_W{1'b0}}, alloc};
      if (admit) begin
        wait_tail_reg <= wait_tail_reg + 1'b1;
      end
      if (alloc) begin
        wait_head_reg <= wait_head_reg + 1'b1;
      end
      for (i = 0; i < WAIT_N; i = i + 1) begin
        if (admit && (wait_tail_reg == i[WAIT_W-1:0])) begin
          wait_killed_reg[i] <= kill_valid_reg && (kill_job_reg == adm_job);
        end else if (kill_valid_reg && (kill_job_reg == wait_job_reg[i])) begin
          wait_killed_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (admit) begin
      wait_job_reg[wait_tail_reg] <= adm_job;
      wait_cell_reg[wait_tail_reg] <= adm_cell;
      wait_iq_addr_reg[wait_tail_reg] <= adm_iq_addr;
      wait_beats_reg[wait_tail_reg] <= adm_beats;
      wait_streams_reg[wait_tail_reg] <= adm_streams;
      wait_symbols_reg[wait_tail_reg] <= adm_symbols;
      wait_tag_reg[wait_tail_reg] <= adm_tag;
      wait_win_base_reg[wait_tail_reg] <= adm_win_base;
      wait_win_limit_reg[wait_tail_reg] <= adm_win_limit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irc_valid_reg <= 1'b0;
    end else if (alloc) begin
      irc_valid_reg <= 1'b1;
    end else if (irc_ready) begin
      irc_valid_reg <= 1'b0;
    end
  end

  // A tile killed while it waited still sends its command, and dl_dma loads
  // it as killed from its own marks and reports it home without reading.
  always @(posedge clk) begin
    if (alloc) begin
      irc_addr_reg <= wait_iq_addr_reg[wait_head_reg];
      irc_beats_reg <= wait_beats_reg[wait_head_reg];
      irc_slot_reg <= slot_free_index;
      irc_job_reg <= alloc_job;
      irc_cell_reg <= wait_cell_reg[wait_head_reg];
      irc_win_base_reg <= wait_win_base_reg[wait_head_reg];
      irc_win_limit_reg <= wait_win_limit_reg[wait_head_reg];
    end
  end

  // IQ writes from the read engine
  wire [SLOT_W-1:0] wr_slot = rdd_dest_index[SLOT_W-1:0];
  wire iq_write = rdd_valid && (rdd_dest == `DL_RD_IQ) && (rdd_dest_index[`DL_DEST_INDEX_W-1:SLOT_W] == 0) &&
      slot_busy_reg[wr_slot] && !slot_killed_reg[wr_slot] &&
      (slot_job_reg[wr_slot] == rdd_job) && (rdd_beat < SLOT_BEATS) &&
      !(kill_valid_reg && (kill_job_reg == rdd_job));

  // IQ writes are registered per slot before they reach the store, so each
  // address copy drives only its own slot's 24 macros. A beat is counted in
  // its slot in the cycle it is written. The data, slot and address take
  // every beat on rdd_valid alone, because the slot checks of iq_write on
  // their 512 enables do not fit behind the input budget.
  reg iq_wr_valid_reg;
  reg [SLOT_W-1:0] iq_wr_slot_reg;
  reg [`DL_DATA_W-1:0] iq_wr_data_reg;
  reg [SLOTS-1:0] slot_wr_en_reg;
  reg [SLOT_ADDR_W-1:0] slot_wr_addr_reg[0:SLOTS-1];

  always @(posedge clk) begin : iq_write_enables
    integer i;
    if (!rst_n) begin
      iq_wr_valid_reg <= 1'b0;
      slot_wr_en_reg  <= {SLOTS{1'b0}};
    end else begin
      iq_wr_valid_reg <= iq_write;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_wr_en_reg[i] <= iq_write && (wr_slot == i[SLOT_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin : iq_write_fields
    integer i;
    if (rdd_valid) begin
      iq_wr_slot_reg <= wr_slot;
      iq_wr_data_reg <= rdd_data;
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rdd_valid && (wr_slot == i[SLOT_W-1:0])) begin
        slot_wr_addr_reg[i] <= rdd_beat[SLOT_ADDR_W-1:0];
      end
    end
  end

  // Streaming
  wire [SLOT_W-1:0] head = order_reg[order_head_reg];
  wire head_present = (order_head_reg != order_tail_reg) || (&slot_busy_reg);
  wire head_dead = slot_killed_reg[head] || (kill_valid_reg && (kill_job_reg == slot_job_reg[head]));
  wire head_loaded = slot_received_reg[head] >= slot_beats_reg[head];

  reg [`DL_RE_W-1:0] stream_re_reg;
  reg stream_half_reg;

  reg [OUT_W:0] out_count_reg;
  reg read_valid_reg;
  reg read_first_reg;
  reg read_last_reg;
  reg [`DL_RE_W-1:0] read_re_reg;
  reg read_tile_last_reg;
  reg [`DL_JOB_W-1:0] read_job_reg;
  reg [`DL_TAG_W-1:0] read_tag_reg;
  reg [SLOT_W-1:0] read_slot_reg;

  reg pend_valid_reg;
  reg pend_killed_reg;
  reg pend_first_reg;
  reg pend_last_reg;
  reg [`DL_RE_W-1:0] pend_re_reg;
  reg pend_tile_last_reg;
  reg [`DL_JOB_W-1:0] pend_job_reg;
  reg [`DL_TAG_W-1:0] pend_tag_reg;
  reg [SLOT_W-1:0] pend_slot_reg;

  wire out_room = ({1'b0, out_count_reg} + {{OUT_W{1'b0}}, read_valid_reg} +
      {{OUT_W{1'b0}}, pend_valid_reg}) < OUT_N;
  wire stream_issue = head_present && !head_dead && head_loaded && out_room;
  wire beat_last = !slot_wide_reg[head] || stream_half_reg;
  wire re_last = (stream_re_reg == slot_last_re_reg[head]);
  wire tile_end = stream_issue && beat_last && re_last;
  wire head_drop = head_present && head_dead;
  wire order_pop = tile_end || head_drop;

  wire [SLOT_ADDR_W-1:0] rd_offset = slot_wide_reg[head] ? {stream_re_reg, stream_half_reg} :
      {{RE_PAD_W{1'b0}}, stream_re_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_re_reg   <= {`DL_RE_W{1'b0}};
      stream_half_reg <= 1'b0;
    end else if (order_pop) begin
      stream_re_reg   <= {`DL_RE_W{1'b0}};
      stream_half_reg <= 1'b0;
    end else if (stream_issue) begin
      if (beat_last) begin
        stream_re_reg   <= stream_re_reg + 1'b1;
        stream_half_reg <= 1'b0;
      end else begin
        stream_half_reg <= 1'b1;
      end
    end
  end

  // Slot table update
  always @(posedge clk) begin : slot_update
    integer i;
    if (!rst_n) begin
      slot_busy_reg   <= {SLOTS{1'b0}};
      slot_killed_reg <= {SLOTS{1'b0}};
      order_head_reg  <= {SLOT_W{1'b0}};
      order_tail_reg  <= {SLOT_W{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (alloc && (slot_free_index == i[SLOT_W-1:0])) begin
          slot_busy_reg[i] <= 1'b1;
          slot_killed_reg[i] <= alloc_killed;
          slot_received_reg[i] <= {`DL_BEATS_W{1'b0}};
        end else if (slot_busy_reg[i]) begin
          if (order_pop && (head == i[SLOT_W-1:0])) begin
            slot_busy_reg[i] <= 1'b0;
          end

          if (kill_valid_reg && (kill_job_reg == slot_job_reg[i])) begin
            slot_killed_reg[i] <= 1'b1;
          end

          if (iq_wr_valid_reg && (iq_wr_slot_reg == i[SLOT_W-1:0])) begin
            slot_received_reg[i] <= slot_received_reg[i] + 1'b1;
          end
        end
      end

      if (alloc) begin
        order_tail_reg <= order_tail_reg + 1'b1;
      end

      if (order_pop) begin
        order_head_reg <= order_head_reg + 1'b1;
      end
    end
  end

  // A tile of 17 to 32 streams takes two beats per RE.
  always @(posedge clk) begin
    if (alloc) begin
      order_reg[order_tail_reg] <= slot_free_index;
      slot_wide_reg[slot_free_index] <= (wait_streams_reg[wait_head_reg] > NARROW_STREAMS);
      slot_job_reg[slot_free_index] <= alloc_job;
      slot_tag_reg[slot_free_index] <= wait_tag_reg[wait_head_reg];
      slot_beats_reg[slot_free_index] <= wait_beats_reg[wait_head_reg];
      slot_last_re_reg[slot_free_index] <=
          {{(`DL_RE_W - `DL_SYMBOLS_W) {1'b0}}, wait_symbols_reg[wait_head_reg]} * SYMBOL_RES - 1'b1;
    end
  end

  // Read pipeline
  //
  // The read address goes to the store through a registered copy per slot,
  // formed in the cycle the beat is picked, so the word comes out two cycles
  // after the pick.
  reg [SLOTS-1:0] slot_rd_en_reg;
  reg [SLOT_ADDR_W-1:0] slot_rd_addr_reg[0:SLOTS-1];

  always @(posedge clk) begin : read_enables
    integer i;
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
      pend_valid_reg <= 1'b0;
      slot_rd_en_reg <= {SLOTS{1'b0}};
    end else begin
      read_valid_reg <= stream_issue;
      pend_valid_reg <= read_valid_reg;
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_rd_en_reg[i] <= stream_issue && (head == i[SLOT_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin : read_fields
    integer i;
    if (stream_issue) begin
      read_first_reg <= !stream_half_reg;
      read_last_reg <= beat_last;
      read_re_reg <= stream_re_reg;
      read_tile_last_reg <= re_last;
      read_job_reg <= slot_job_reg[head];
      read_tag_reg <= slot_tag_reg[head];
      read_slot_reg <= head;
    end

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (stream_issue && (head == i[SLOT_W-1:0])) begin
        slot_rd_addr_reg[i] <= rd_offset;
      end
    end

    if (read_valid_reg) begin
      pend_killed_reg <= kill_valid_reg && (kill_job_reg == read_job_reg);
      pend_first_reg <= read_first_reg;
      pend_last_reg <= read_last_reg;
      pend_re_reg <= read_re_reg;
      pend_tile_last_reg <= read_tile_last_reg;
      pend_job_reg <= read_job_reg;
      pend_tag_reg <= read_tag_reg;
      pend_slot_reg <= read_slot_reg;
    end
  end

  // IQ store, one RAM per slot
  wire [`DL_DATA_W-1:0] slot_rd_data[0:SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      dl_ram_1r1w #(
          .WIDTH(`DL_DATA_W),
          .DEPTH(SLOT_BEATS)
      ) u_iq_ram (
          .clk(clk),
          .wr_en(slot_wr_en_reg[g]),
          .wr_addr(slot_wr_addr_reg[g]),
          .wr_data(iq_wr_data_reg),
          .rd_en(slot_rd_en_reg[g]),
          .rd_addr(slot_rd_addr_reg[g]),
          .rd_data(slot_rd_data[g])
      );
    end
  endgenerate

  wire [`DL_DATA_W-1:0] iq_rd_data = slot_rd_data[pend_slot_reg];

  // Output queue
  reg [OUT_N-1:0] out_killed_reg;
  reg [OUT_N-1:0] out_first_reg;
  reg [OUT_N-1:0] out_last_reg;
  reg [OUT_N-1:0] out_tile_last_reg;
  reg [`DL_DATA_W-1:0] out_data_reg[0:OUT_N-1];
  reg [`DL_RE_W-1:0] out_re_reg[0:OUT_N-1];
  reg [`DL_JOB_W-1:0] out_job_reg[0:OUT_N-1];
  reg [`DL_TAG_W-1:0] out_tag_reg[0:OUT_N-1];
  reg [OUT_W-1:0] out_head_reg;
  reg [OUT_W-1:0] out_tail_reg;

  wire out_present = (out_count_reg != 0);
  wire out_dead = out_killed_reg[out_head_reg] ||
      (kill_valid_reg && (kill_job_reg == out_job_reg[out_head_reg]));
  wire out_pop = out_present && (out_dead || iq_ready);
  wire out_push = pend_valid_reg;

  always @(posedge clk) begin : out_update
    integer i;
    if (!rst_n) begin
      out_count_reg  <= {(OUT_W + 1) {1'b0}};
      out_head_reg   <= {OUT_W{1'b0}};
      out_tail_reg   <= {OUT_W{1'b0}};
      out_killed_reg <= {OUT_N{1'b0}};
      out_first_reg <= {OUT_N{1'b0}};
      out_last_reg <= {OUT_N{1'b0}};
      out_tile_last_reg <= {OUT_N{1'b0}};
    end else begin
      if (out_push && !out_pop) begin
        out_count_reg <= out_count_reg + 1'b1;
      end else if (!out_push && out_pop) begin
        out_count_reg <= out_count_reg - 1'b1;
      end

      if (out_push) begin
        out_tail_reg <= out_tail_reg + 1'b1;
      end

      if (out_pop) begin
        out_head_reg <= out_head_reg + 1'b1;
      end

      for (i = 0; i < OUT_N; i = i + 1) begin
        if (out_push && (out_tail_reg == i[OUT_W-1:0])) begin
          out_killed_reg[i] <= pend_killed_reg || (kill_valid_reg && (kill_job_reg == pend_job_reg));
          out_first_reg[i] <= pend_first_reg;
          out_last_reg[i] <= pend_last_reg;
          out_tile_last_reg[i] <= pend_tile_last_reg;
        end else if (kill_valid_reg && (kill_job_reg == out_job_reg[i])) begin
          out_killed_reg[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (out_push) begin
      out_data_reg[out_tail_reg] <= iq_rd_data;
      out_re_reg[out_tail_reg] <= pend_re_reg;
      out_job_reg[out_tail_reg] <= pend_job_reg;
      out_tag_reg[out_tail_reg] <= pend_tag_reg;
    end
  end

  assign iq_valid = out_present && !out_dead;
  assign iq_data = out_data_reg[out_head_reg];
  assign iq_first = out_first_reg[out_head_reg];
  assign iq_last = out_last_reg[out_head_reg];
  assign iq_re = out_re_reg[out_head_reg];
  assign iq_tile_last_re = out_tile_last_reg[out_head_reg];
  assign iq_job = out_job_reg[out_head_reg];
  assign iq_tag = out_tag_reg[out_head_reg];

  // H store
  wire h_write = rdd_valid && (rdd_dest == `DL_RD_HSTORE) && (rdd_beat < H_BEATS);
  wire [H_ADDR_W-1:0] h_wr_addr = {
    rdd_dest_index[`DL_CELL_W-1:0], rdd_dest_index[`DL_CELL_W+:H_ENTRY_W], rdd_beat[H_BEAT_W-1:0]
  };
  wire [H_ADDR_W-1:0] h_rd_addr = {chan_h_entry, h_use_entry[chan_h_entry], chan_h_beat[H_BEAT_W-1:0]};

  // The read request is registered before it reaches the 32 macros of the
  // store, and the word goes out straight from the RAM, so dl_chan still
  // gets it two cycles after its request. A write is registered as well, with
  // the beat in iq_wr_data_reg, because the write address on the macros does
  // not fit behind the input budget. dl_chan reads an entry only after its
  // read status has gone through dl_jobq, many cycles after the last beat.
  reg h_wr_en_reg;
  reg [H_ADDR_W-1:0] h_wr_addr_reg;
  reg h_rd_en_reg;
  reg [H_ADDR_W-1:0] h_rd_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_wr_en_reg <= 1'b0;
    end else begin
      h_wr_en_reg <= h_write;
    end
  end

  always @(posedge clk) begin
    if (h_write) begin
      h_wr_addr_reg <= h_wr_addr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      h_rd_en_reg <= 1'b0;
    end else begin
      h_rd_en_reg <= chan_h_rd;
    end
  end

  always @(posedge clk) begin
    if (chan_h_rd) begin
      h_rd_addr_reg <= h_rd_addr;
    end
  end

  dl_ram_1r1w #(
      .WIDTH(`DL_DATA_W),
      .DEPTH(H_DEPTH)
  ) u_h_ram (
      .clk(clk),
      .wr_en(h_wr_en_reg),
      .wr_addr(h_wr_addr_reg),
      .wr_data(iq_wr_data_reg),
      .rd_en(h_rd_en_reg),
      .rd_addr(h_rd_addr_reg),
      .rd_data(chan_h_data)
  );

  // Beat 32 and above lie outside a 2 KiB block.
  wire unused_h_beat = |chan_h_beat[`DL_H_BEAT_W-1:H_BEAT_W];

  assign irc_valid = irc_valid_reg;
  assign irc_addr = irc_addr_reg;
  assign irc_beats = irc_beats_reg;
  assign irc_dest_index = {{(`DL_DEST_INDEX_W - SLOT_W) {1'b0}}, irc_slot_reg};
  assign irc_job = irc_job_reg;
  assign irc_cell = irc_cell_reg;
  assign irc_win_base = irc_win_base_reg;
  assign irc_win_limit = irc_win_limit_reg;

endmodule
