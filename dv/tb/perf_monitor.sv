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
