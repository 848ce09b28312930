// Capacity, latency, channel occupancy and unit rates, bound into dl_top
`timescale 1ns / 1ps

module perf_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,

    input logic [ 4:0] m_axi_arid,
    input logic [39:0] m_axi_araddr,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 4:0] m_axi_rid,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [ 4:0] m_axi_awid,
    input logic [39:0] m_axi_awaddr,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic [ 4:0] m_axi_bid,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,

    input logic       mfb_done_valid,
    input logic [2:0] mfb_done_ntiles,
    input logic       mre_valid,
    input logic       mre_ready,
    input logic       mre_last_of_tile,
    input logic       lre_valid,
    input logic       lre_ready,
    input logic       lre_last_of_tile
);

  localparam int NCELLS = 8;

  typedef struct {
    int cell_index;
    longint unsigned base;
    longint unsigned limit;
  } range_t;

  bit active = 0;
  longint unsigned cycle = 0;

  // Case description from perf.txt
  range_t h_ranges[$];
  range_t cring_ranges[$];
  int unsigned dring_size[NCELLS];
  bit latency_cell[NCELLS];

  // Doorbells and completions per cell
  longint unsigned posted[NCELLS];
  longint unsigned completed[NCELLS];
  int unsigned last_prod[NCELLS];
  longint unsigned doorbell_upto[NCELLS][$];
  longint unsigned doorbell_time[NCELLS][$];
  bit latency_armed[NCELLS];
  longint unsigned latency_start[NCELLS];

  // Register writes in flight
  logic [11:0] write_addr;
  logic [31:0] write_data;
  bit write_full;
  bit bvalid_seen;

  // Manager port
  bit ar_open;
  bit ar_is_h[32];
  bit aw_is_cmpl[32];
  int aw_cell[32];
  longint unsigned r_beats_h = 0;
  longint unsigned r_beats_other = 0;
  longint unsigned w_beats = 0;
  longint unsigned ar_bursts = 0;
  longint unsigned aw_bursts = 0;
  longint unsigned reads_open = 0;
  longint unsigned writes_open = 0;
  longint unsigned read_depth_sum = 0;
  longint unsigned write_depth_sum = 0;
  longint unsigned first_doorbell = 0;
  longint unsigned last_completion = 0;

  // Unit boundaries
  longint unsigned chan_blocks = 0, chan_tiles = 0, chan_first = 0, chan_last = 0, chan_first_tiles = 0;
  longint unsigned mf_tiles = 0, mf_first = 0, mf_last = 0;
  longint unsigned las_tiles = 0, las_first = 0, las_last = 0;
  logic mfb_done_q;

  function automatic int find_range(range_t ranges[$], longint unsigned addr);
    foreach (ranges[i]) if (addr >= ranges[i].base && addr <= ranges[i].limit) return i;
    return -1;
  endfunction

  function automatic void load();
    string case_dir, line, keyword;
    int fd, cell_index, size, count;
    longint unsigned base, limit;
    range_t r;
    if (!$value$plusargs("CASE=%s", case_dir)) return;
    fd = $fopen({case_dir, "/perf.txt"}, "r");
    if (fd == 0) return;
    active = 1;
    while ($fgets(line, fd) != 0) begin
      keyword = "";
      count = $sscanf(line, "%s", keyword);
      if (keyword == "cell") begin
        count = $sscanf(line, "%s %d %d %h %h", keyword, cell_index, size, base, limit);
        if (count == 5 && cell_index >= 0 && cell_index < NCELLS) begin
          dring_size[cell_index] = size;
          r.cell_index = cell_index;
          r.base = base;
          r.limit = limit;
          cring_ranges.push_back(r);
        end else $display("ERROR perf_monitor: perf.txt line not understood: %s", line);
      end else if (keyword == "hbuf") begin
        count = $sscanf(line, "%s %d %h %h", keyword, cell_index, base, limit);
        if (count == 4 && cell_index >= 0 && cell_index < NCELLS) begin
          r.cell_index = cell_index;
          r.base = base;
          r.limit = limit;
          h_ranges.push_back(r);
        end else $display("ERROR perf_monitor: perf.txt line not understood: %s", line);
      end else if (keyword == "latency") begin
        count = $sscanf(line, "%s %d", keyword, cell_index);
        if (count == 2 && cell_index >= 0 && cell_index < NCELLS) latency_cell[cell_index] = 1;
        else $display("ERROR perf_monitor: perf.txt line not understood: %s", line);
      end
    end
    $fclose(fd);
    $display("PERF monitor %0d cells %0d H buffers", cring_ranges.size(), h_ranges.size());
  endfunction

  initial begin
    foreach (dring_size[i]) begin
      dring_size[i] = 2;
      latency_cell[i] = 0;
      posted[i] = 0;
      completed[i] = 0;
      last_prod[i] = 0;
      latency_armed[i] = 0;
    end
    load();
  end

  // Doorbell time of the k-th descriptor of a cell
  function automatic longint unsigned doorbell_of(int cell_index, longint unsigned k);
    foreach (doorbell_upto[cell_index][i]) if (doorbell_upto[cell_index][i] > k) return doorbell_time[cell_index][i];
    return 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (active && rst_n) begin

      // Doorbell at the edge that raises BVALID of a DRING_PROD write
      if (s_axil_awvalid && s_axil_awready) write_addr <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        write_data <= s_axil_wdata;
        write_full <= (s_axil_wstrb == 4'hF);
      end
      bvalid_seen <= s_axil_bvalid;
      if (s_axil_bvalid && !bvalid_seen && write_full && write_addr >= 12'h100 && write_addr < 12'h500 &&
          {write_addr[6:2], 2'b00} == 7'h2C) begin
        automatic int c = (int'(write_addr) - 'h100) / 'h80;
        automatic int unsigned modulus = 2 * dring_size[c];
        automatic int unsigned prod = write_data % modulus;
        automatic int unsigned fresh = (prod + modulus - last_prod[c]) % modulus;
        if (fresh != 0) begin
          automatic bit idle = (completed[c] == posted[c]);
          if (posted[c] == 0 && completed[c] == 0 && first_doorbell == 0) first_doorbell = cycle;
          posted[c] += fresh;
          last_prod[c] = prod;
          doorbell_upto[c].push_back(posted[c]);
          doorbell_time[c].push_back(cycle);
          $display("PERF doorbell %0d %0d %0d", c, cycle, posted[c]);
          if (latency_cell[c] && idle && !latency_armed[c]) begin
            latency_armed[c] = 1;
            latency_start[c] = cycle;
          end
        end
      end

      // First cycle of each read request, and its kind
      ar_open <= m_axi_arvalid && !m_axi_arready;
      if (m_axi_arvalid && !ar_open) begin
        automatic int h = find_range(h_ranges, m_axi_araddr);
        if (h >= 0 && latency_armed[h_ranges[h].cell_index]) begin
          automatic int c = h_ranges[h].cell_index;
          latency_armed[c] = 0;
          $display("PERF latency %0d %0d %0d %0d", c, latency_start[c], cycle, cycle - latency_start[c]);
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        ar_bursts++;
        ar_is_h[m_axi_arid] = find_range(h_ranges, m_axi_araddr) >= 0;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (ar_is_h[m_axi_rid]) r_beats_h++;
        else r_beats_other++;
      end

      // Completion records, counted at their write response
      if (m_axi_awvalid && m_axi_awready) begin
        automatic int k = find_range(cring_ranges, m_axi_awaddr);
        aw_bursts++;
        aw_is_cmpl[m_axi_awid] = k >= 0;
        aw_cell[m_axi_awid] = k >= 0 ? cring_ranges[k].cell_index : -1;
      end
      if (m_axi_wvalid && m_axi_wready) w_beats++;

      // Transactions in flight, summed over the cycles after the first doorbell
      reads_open = reads_open + (m_axi_arvalid && m_axi_arready) - (m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open = writes_open + (m_axi_awvalid && m_axi_awready) - (m_axi_bvalid && m_axi_bready);
      if (first_doorbell != 0) begin
        read_depth_sum += reads_open;
        write_depth_sum += writes_open;
      end
      if (m_axi_bvalid && m_axi_bready && aw_is_cmpl[m_axi_bid]) begin
        automatic int c = aw_cell[m_axi_bid];
        automatic longint unsigned rung = doorbell_of(c, completed[c]);
        $display("PERF complete %0d %0d %0d %0d %0d", c, completed[c], rung, cycle, cycle - rung);
        $fflush;
        completed[c]++;
        last_completion = cycle;
        aw_is_cmpl[m_axi_bid] = 0;
      end

      // dl_chan bank commits, dl_mf and dl_las tile ends
      mfb_done_q <= mfb_done_valid;
      if (mfb_done_valid && !mfb_done_q) begin
        if (chan_blocks == 0) begin
          chan_first = cycle;
          chan_first_tiles = mfb_done_ntiles;
        end
        chan_blocks++;
        chan_tiles += mfb_done_ntiles;
        chan_last = cycle;
      end
      if (mre_valid && mre_ready && mre_last_of_tile) begin
        if (mf_tiles == 0) mf_first = cycle;
        mf_tiles++;
        mf_last = cycle;
      end
      if (lre_valid && lre_ready && lre_last_of_tile) begin
        if (las_tiles == 0) las_first = cycle;
        las_tiles++;
        las_last = cycle;
      end
    end
  end

  final begin
    if (active) begin
      $display("PERF traffic %0d %0d %0d %0d %0d %0d %0d %0d %0d", r_beats_h, r_beats_other, w_beats, ar_bursts,
               aw_bursts, first_doorbell, last_completion, read_depth_sum, write_depth_sum);
      $display("PERF unit chan %0d %0d %0d %0d", chan_tiles - chan_first_tiles, chan_first, chan_last, chan_blocks);
      $display("PERF unit mf %0d %0d %0d %0d", mf_tiles - 1, mf_first, mf_last, mf_tiles);
      $display("PERF unit las %0d %0d %0d %0d", las_tiles - 1, las_first, las_last, las_tiles);
    end
  end

endmodule

bind dl_top perf_monitor u_perf_monitor (.*);

// Handshake states and per-block event times on the tile path, bound into dl_top
//
// Every handshake is counted as busy (valid and ready), blocked (valid, not
// ready), starved (ready or waiting, not valid) or idle, with the blocking
// cause where one unit can have several. Event times are kept per kind in
// order, so with one cell the k-th event of every kind belongs to block k.
module perf_pace_probe (
    input logic clk,
    input logic rst_n,

    input logic turn_valid,
    input logic turn_ready,
    input logic tile_valid,
    input logic tile_ready,
    input logic iq_slot_free,
    input logic iq_cmd_pending,
    input logic irc_valid,
    input logic irc_ready,
    input logic rdc_valid,
    input logic rdc_ready,
    input logic [1:0] rdc_dest,
    input logic rds_valid,
    input logic [1:0] rds_dest,
    input logic blk_head_valid,
    input logic blk_valid,
    input logic blk_ready,
    input logic hdone_valid,
    input logic [1:0] chan_front_state,
    input logic [7:0] chan_slot_busy,
    input logic chan_bank_free,
    input logic chan_factor_busy,
    input logic chan_factor_finished,
    input logic chan_to_factor,
    input logic chan_to_post,
    input logic chan_post_busy,
    input logic mfb_done_valid,
    input logic [3:0] mfb_free,
    input logic iq_head_present,
    input logic iq_head_loaded,
    input logic iq_valid,
    input logic iq_ready,
    input logic iq_first,
    input logic iq_last,
    input logic [7:0] iq_re,
    input logic iq_tile_last_re,
    input logic mf_bank_ready,
    input logic mf_context_free,
    input logic mre_valid,
    input logic mre_ready,
    input logic mre_last_of_tile,
    input logic lre_valid,
    input logic lre_ready,
    input logic lre_last_of_tile,
    input logic llr_valid,
    input logic llr_ready,
    input logic slot_free_valid
);

  typedef enum int {
    E_TURN,
    E_TILE,
    E_IRC,
    E_IQ_LAND,
    E_H_READ,
    E_H_LAND,
    E_BLK,
    E_H_DONE,
    E_FACTOR,
    E_POST,
    E_COMMIT,
    E_MF_START,
    E_MF_END,
    E_MRE,
    E_LRE,
    E_BANK_FREE,
    E_SLOT_FREE,
    E_COUNT
  } event_t;

  localparam string EVENT_NAMES[E_COUNT] = '{
      "turn", "tile", "irc", "iq_land", "h_read", "h_land", "blk", "h_done", "factor", "post", "commit",
      "mf_start", "mf_end", "mre", "lre", "bank_free", "slot_free"};

  bit active = 0;
  longint unsigned cycle = 0;
  longint unsigned times[E_COUNT][$];
  longint unsigned counts[string];
  logic mfb_done_q;
  logic [3:0] mfb_free_q;

  initial begin
    string case_dir;
    active = $value$plusargs("CASE=%s", case_dir);
  end

  function automatic void note(event_t kind, int repeat_count = 1);
    for (int i = 0; i < repeat_count; i++) times[kind].push_back(cycle);
  endfunction

  function automatic void count(string name);
    if (counts.exists(name)) counts[name]++;
    else counts[name] = 1;
  endfunction

  // One handshake, with the cause of a block or a starve named by the caller
  function automatic void handshake(string name, logic valid, logic ready, string blocked_cause = "",
                                    string starved_cause = "");
    if (valid && ready) count({name, ".busy"});
    else if (valid) count({name, ".blocked", blocked_cause});
    else if (ready) count({name, ".starved", starved_cause});
    else count({name, ".idle", starved_cause});
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    mfb_done_q <= mfb_done_valid;
    mfb_free_q <= mfb_free;
    if (active && rst_n) begin

      // Events
      if (turn_valid && turn_ready) note(E_TURN);
      if (tile_valid && tile_ready) note(E_TILE);
      if (irc_valid && irc_ready) note(E_IRC);
      if (rds_valid && rds_dest == 2'd2) note(E_IQ_LAND);
      if (rdc_valid && rdc_ready && rdc_dest == 2'd1) note(E_H_READ);
      if (rds_valid && rds_dest == 2'd1) note(E_H_LAND);
      if (blk_valid && blk_ready) note(E_BLK);
      if (hdone_valid) note(E_H_DONE);
      if (chan_to_factor) note(E_FACTOR);
      if (chan_to_post) note(E_POST);
      if (mfb_done_valid && !mfb_done_q) note(E_COMMIT);
      if (iq_valid && iq_ready && iq_first && iq_re == 0) note(E_MF_START);
      if (iq_valid && iq_ready && iq_last && iq_tile_last_re) note(E_MF_END);
      if (mre_valid && mre_ready && mre_last_of_tile) note(E_MRE);
      if (lre_valid && lre_ready && lre_last_of_tile) note(E_LRE);
      note(E_BANK_FREE, $countones(mfb_free & ~mfb_free_q));
      if (slot_free_valid) note(E_SLOT_FREE);

      // Handshakes, counted from the first block command on
      if (times[E_BLK].size() > 0 || (blk_valid && blk_ready)) begin
        count("cycles");
        handshake("turn", turn_valid, turn_ready);
        handshake("tile", tile_valid, tile_ready,
                  !iq_slot_free ? "_iq_slots" : iq_cmd_pending ? "_iq_command" : "_other",
                  turn_valid ? "_turn" : "");
        handshake("irc", irc_valid, irc_ready);
        handshake("h_read", rdc_valid && rdc_dest == 2'd1, rdc_ready);
        handshake("blk", blk_valid, blk_ready,
                  chan_front_state != 2'd0 ? "_front" : chan_slot_busy == 8'hff ? "_block_slots" :
                  !chan_bank_free ? "_mf_bank" : "_other",
                  blk_head_valid ? "_h_store" : "_no_tile");
        count($sformatf("chan_front.state%0d", chan_front_state));
        if (chan_factor_busy && !chan_factor_finished) count("chan_factor.work");
        else if (chan_factor_busy) count("chan_factor.blocked_post");
        else count("chan_factor.idle");
        count(chan_post_busy ? "chan_post.busy" : "chan_post.idle");
        count($sformatf("chan_slots.used%0d", $countones(chan_slot_busy)));
        count($sformatf("mf_banks.full%0d", $countones(~mfb_free)));
        handshake("iq", iq_valid, iq_ready,
                  !mf_bank_ready ? "_mf_bank" : !mf_context_free ? "_mf_context" : "_mf_array",
                  !iq_head_present ? "_no_tile" : !iq_head_loaded ? "_iq_landing" : "_queue");
        handshake("mre", mre_valid, mre_ready);
        handshake("lre", lre_valid, lre_ready);
        handshake("llr", llr_valid, llr_ready);
      end
    end
  end

  final begin
    if (active) begin
      foreach (counts[name]) $display("PERF pace_count %s %0d", name, counts[name]);
      for (int kind = 0; kind < E_COUNT; kind++) begin
        string line;
        line = $sformatf("PERF pace_event %s", EVENT_NAMES[kind]);
        foreach (times[kind][i]) line = {line, $sformatf(" %0d", times[kind][i])};
        $display("%s", line);
      end
    end
  end

endmodule

bind dl_top perf_pace_probe u_perf_pace_probe (
    .clk(clk),
    .rst_n(rst_n),
    .turn_valid(turn_valid),
    .turn_ready(turn_ready),
    .tile_valid(tile_valid),
    .tile_ready(tile_ready),
    .iq_slot_free(u_tile.u_iq.slot_free_found),
    .iq_cmd_pending(u_tile.u_iq.irc_valid_reg),
    .irc_valid(irc_valid),
    .irc_ready(irc_ready),
    .rdc_valid(rdc_valid),
    .rdc_ready(rdc_ready),
    .rdc_dest(rdc_dest),
    .rds_valid(rds_valid),
    .rds_dest(rds_dest),
    .blk_head_valid(u_jobq.head_valid),
    .blk_valid(blk_valid),
    .blk_ready(blk_ready),
    .hdone_valid(hdone_valid),
    .chan_front_state(u_chan.f_state_reg),
    .chan_slot_busy(u_chan.u_slots.slot_busy_reg),
    .chan_bank_free(u_chan.mfb_free[u_chan.bank_next]),
    .chan_factor_busy(u_chan.l_busy_reg),
    .chan_factor_finished(u_chan.l_finished),
    .chan_to_factor(u_chan.to_factor),
    .chan_to_post(u_chan.to_post),
    .chan_post_busy(u_chan.post_busy),
    .mfb_done_valid(mfb_done_valid),
    .mfb_free(mfb_free),
    .iq_head_present(u_tile.u_iq.head_present),
    .iq_head_loaded(u_tile.u_iq.head_loaded),
    .iq_valid(iq_valid),
    .iq_ready(iq_ready),
    .iq_first(iq_first),
    .iq_last(iq_last),
    .iq_re(iq_re),
    .iq_tile_last_re(iq_tile_last_re),
    .mf_bank_ready(u_mf.bank_ready),
    .mf_context_free(u_mf.context_free),
    .mre_valid(mre_valid),
    .mre_ready(mre_ready),
    .mre_last_of_tile(mre_last_of_tile),
    .lre_valid(lre_valid),
    .lre_ready(lre_ready),
    .lre_last_of_tile(lre_last_of_tile),
    .llr_valid(llr_valid),
    .llr_ready(llr_ready),
    .slot_free_valid(slot_free_valid)
);
