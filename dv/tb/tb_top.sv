// Top-level harness: dl_top, memory, host and the case runner
`timescale 1ns / 1ps

module tb_top;

  localparam int ID_W = 5;
  localparam int ADDR_W = 40;
  localparam longint unsigned DEFAULT_WATCHDOG = 2_000_000;
  localparam int MAX_REPORT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mem_hold = 1'b0;

  // 333 MHz
  always #1.5 clk = ~clk;

  // AXI4-Lite
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  // AXI4
  logic [ID_W-1:0] m_axi_awid;
  logic [ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [ID_W-1:0] m_axi_arid;
  logic [ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [ID_W-1:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic [7:0] irq;

`ifdef DL_REDUCED
  dl_top_reduced u_dut (
`else
  dl_top u_dut (
`endif
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .irq           (irq)
  );

  axi_mem #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n | mem_hold),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  axil_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready)
  );

  // Case state
  string case_dir;
  string case_name;
  int unsigned errors = 0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = DEFAULT_WATCHDOG;
  int unsigned host_line = 0;
  string host_text = "";

  typedef struct {
    int cell_index;
    longint unsigned base;
    longint unsigned limit;
  } window_t;
  window_t windows[$];
  logic [511:0] initial_beats[longint unsigned];

  function automatic void error(string text);
    errors++;
    if (errors <= MAX_REPORT) $display("ERROR %s", text);
  endfunction

  function automatic int unsigned total_errors();
    return errors + tb_pkg::checker_errors + u_mem.region_errors + u_mem.rewrite_errors +
        u_host.error_count;
  endfunction

  function automatic void finish_case(string note);
    int unsigned total = total_errors();
    $display("NOTE %s: memory saw %s", case_name, u_mem.summary());
    if (total == 0 && note == "")
      $display("PASS %s (%0d cycles)", case_name, cycle);
    else
      $display("FAIL %s: %0d errors %s(%0d cycles)", case_name, total, note, cycle);
    $finish;
  endfunction

  // Cycle count and watchdog
  // Mutant runs cap every case's watchdog, because a hung design would
  // otherwise run to the case's own generous limit.
  longint unsigned watchdog_cap = 0;
  initial void'($value$plusargs("WATCHDOG_CAP=%d", watchdog_cap));

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit || (watchdog_cap != 0 && cycle >= watchdog_cap)) begin
      $display("ERROR watchdog: no finish after %0d cycles, at host.txt line %0d: %s", cycle, host_line,
               host_text);
      errors++;
      finish_case("watchdog ");
    end
  end

  bit trace_axi = $test$plusargs("TRACE_AXI");

  // After reset the block stays off the memory port until a producer index is written.
  bit doorbell_seen = 0;
  bit early_access_reported = 0;

  always @(posedge clk) begin
    if (!rst_n) doorbell_seen <= 0;
    else if (s_axil_awvalid && s_axil_awready && s_axil_awaddr >= 12'h100 && s_axil_awaddr < 12'h500 &&
             s_axil_awaddr[6:2] == 5'(32'h2C >> 2))
      doorbell_seen <= 1;
    if (rst_n && !doorbell_seen && !early_access_reported && (m_axi_arvalid || m_axi_awvalid)) begin
      early_access_reported <= 1;
      error("memory access after reset before any DRING_PROD write");
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (trace_axi) begin
        if (m_axi_arvalid && m_axi_arready)
          $display("%0d AR id %0d addr %010h len %0d", cycle, m_axi_arid, m_axi_araddr, m_axi_arlen);
        if (m_axi_rvalid && m_axi_rready)
          $display("%0d R  id %0d resp %0d last %0d", cycle, m_axi_rid, m_axi_rresp, m_axi_rlast);
        if (m_axi_awvalid && m_axi_awready)
          $display("%0d AW id %0d addr %010h len %0d", cycle, m_axi_awid, m_axi_awaddr, m_axi_awlen);
        if (m_axi_wvalid && m_axi_wready)
          $display("%0d W  strb %016h last %0d", cycle, m_axi_wstrb, m_axi_wlast);
        if (m_axi_awvalid && !m_axi_awready) $display("%0d AW waiting", cycle);
        if (m_axi_wvalid && !m_axi_wready) $display("%0d W  waiting", cycle);
        if (m_axi_bvalid && m_axi_bready) $display("%0d B  id %0d resp %0d", cycle, m_axi_bid, m_axi_bresp);
        if (s_axil_awvalid && s_axil_awready) $display("%0d REG write %03h", cycle, s_axil_awaddr);
        if (s_axil_rvalid && s_axil_rready) $display("%0d REG read data %08h", cycle, s_axil_rdata);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Job tracking and the window of the issuing cell
  //
  // A burst belongs to a cell through the ring it reads or writes, or through the buffers of a
  // descriptor the cell has fetched (decoded from the descriptor's read data). The burst must lie
  // in that cell's window. A completion record closes its job, and from then on no burst of the
  // job may be issued. When buffers of several open jobs overlap, the burst is only checked
  // against their windows and counted for none of them.

  localparam int OWNER_NONE = 0;
  localparam int OWNER_DESCRIPTOR = 1;
  localparam int OWNER_COMPLETION = 2;
  localparam int OWNER_DATA = 3;

  typedef struct {
    int cell_index;
    logic [31:0] tag;
    longint unsigned ring_addr;
    longint unsigned in_base[3];
    longint unsigned in_len[3];
    longint unsigned out_base[17];
    longint unsigned out_len[17];
    bit closed;
    int reads_open;
    int writes_open;
    int reads_seen;
  } job_t;

  typedef struct {
    int kind;
    int cell_index;
    int job;
    longint unsigned first;
    longint unsigned last;
  } owner_t;

  typedef longint unsigned cycle_q_t[$];

  job_t jobs[$];
  owner_t read_owner[32];
  owner_t write_owner[32];
  owner_t w_order[$];
  int unsigned w_order_beats;
  cycle_q_t completion_cycles[8];

  function automatic longint unsigned pad64(longint unsigned bytes);
    return (bytes + 63) / 64 * 64;
  endfunction

  function automatic bit cell_window(int cell_index, output longint unsigned base, output longint unsigned limit);
    foreach (windows[i]) begin
      if (windows[i].cell_index == cell_index) begin
        base  = windows[i].base;
        limit = windows[i].limit;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit inside_span(longint unsigned first, longint unsigned last, longint unsigned base,
                                     longint unsigned len);
    return len != 0 && first >= base && last <= base + len - 1;
  endfunction

  // Extents of every buffer as the descriptor gives them, padded as in the window check
  function automatic job_t decode_descriptor(int cell_index, longint unsigned ring_addr, logic [511:0] beat);
    job_t j;
    logic [31:0] w[16];
    int unsigned prb_count, symbols, streams, layers, chblk, nblocks, re_stride, tile_stride, block_stride;
    longint unsigned hi;
    for (int i = 0; i < 16; i++) w[i] = beat[32*i+:32];
    prb_count = w[1][24:16];
    symbols = w[2][3:0];
    streams = w[2][13:8];
    layers = w[2][20:16];
    if (layers > 16) layers = 16;
    chblk = (w[2][25:24] == 3) ? 1 : (1 << w[2][25:24]);
    nblocks = (prb_count + chblk - 1) / chblk;
    re_stride = (streams <= 16) ? 64 : 128;
    tile_stride = (symbols * 12 * re_stride + 1023) / 1024 * 1024;
    block_stride = (layers * re_stride + 1023) / 1024 * 1024;
    j.cell_index = cell_index;
    j.tag = w[15];
    j.ring_addr = ring_addr;
    for (int i = 0; i < 3; i++) begin
      hi = w[13][8*i+:8];
      j.in_base[i] = (hi << 32) | w[8+i];
    end
    j.in_len[0] = longint'(prb_count) * tile_stride;
    j.in_len[1] = longint'(nblocks) * block_stride;
    j.in_len[2] = pad64(4 * nblocks);
    hi = w[13][31:24];
    for (int l = 0; l < 16; l++) begin
      j.out_base[l] = ((hi << 32) | w[11]) + longint'(l) * w[7];
      j.out_len[l] = (l < layers) ? pad64(longint'(symbols) * prb_count * 12 * (2 + 2 * w[3][2*l+:2])) : 0;
    end
    hi = w[14][7:0];
    j.out_base[16] = (hi << 32) | w[12];
    j.out_len[16] = pad64(32 * nblocks);
    j.closed = 0;
    j.reads_open = 0;
    j.writes_open = 0;
    j.reads_seen = 0;
    return j;
  endfunction

  function automatic bit job_covers(int index, bit write, longint unsigned first, longint unsigned last);
    if (write) begin
      for (int i = 0; i < 17; i++)
        if (inside_span(first, last, jobs[index].out_base[i], jobs[index].out_len[i])) return 1;
    end else begin
      for (int i = 0; i < 3; i++)
        if (inside_span(first, last, jobs[index].in_base[i], jobs[index].in_len[i])) return 1;
    end
    return 0;
  endfunction

  function automatic owner_t find_owner(bit write, logic [ADDR_W-1:0] addr, logic [7:0] len);
    owner_t o;
    int open_jobs[$];
    int closed_jobs[$];
    o.kind = OWNER_NONE;
    o.cell_index = -1;
    o.job = -1;
    o.first = addr;
    o.last = o.first + (longint'(len) + 1) * 64 - 1;

    // rings first
    for (int c = 0; c < 8; c++) begin
      if (!ring_set[c]) continue;
      begin
      longint unsigned base = write ? {cring_base[c][39:6], 6'd0} : dring_base[c];
      longint unsigned bytes = write ? pad64(cring_base[c][5:0] + 32 * cring_size[c]) : 64 * dring_size[c];
      if (inside_span(o.first, o.last, base, bytes)) begin
        o.kind = write ? OWNER_COMPLETION : OWNER_DESCRIPTOR;
        o.cell_index = c;
        return o;
      end
      end
    end

    foreach (jobs[i]) begin
      if (job_covers(i, write, o.first, o.last)) begin
        if (jobs[i].closed) closed_jobs.push_back(i);
        else open_jobs.push_back(i);
      end
    end
    if (open_jobs.size() != 0) begin
      o.kind = OWNER_DATA;
      o.cell_index = jobs[open_jobs[0]].cell_index;
      o.job = (open_jobs.size() == 1) ? open_jobs[0] : -1;
      foreach (open_jobs[k]) if (jobs[open_jobs[k]].cell_index != o.cell_index) o.cell_index = -2;
    end else if (closed_jobs.size() != 0) begin
      automatic int last_job = closed_jobs[closed_jobs.size()-1];
      error($sformatf("%s burst %010h..%010h after the completion of its job (cell %0d, tag %08h)",
                      write ? "write" : "read", o.first, o.last, jobs[last_job].cell_index, jobs[last_job].tag));
      o.kind = OWNER_DATA;
      o.cell_index = jobs[last_job].cell_index;
    end
    return o;
  endfunction

  function automatic void check_owner_window(bit write, owner_t o);
    longint unsigned base;
    longint unsigned limit;
    string kind = write ? "write" : "read";
    if (o.kind == OWNER_NONE) begin
      error($sformatf("%s burst %010h..%010h in no ring and no buffer of a fetched descriptor", kind, o.first,
                      o.last));
      return;
    end
    if (o.cell_index == -2) begin
      // buffers of open jobs of different cells overlap: the burst must fit one of their windows
      foreach (windows[i]) if (o.first >= windows[i].base && o.last <= windows[i].limit) return;
      error($sformatf("%s burst %010h..%010h outside every cell window", kind, o.first, o.last));
      return;
    end
    if (!cell_window(o.cell_index, base, limit)) begin
      error($sformatf("%s burst %010h..%010h of cell %0d, which has no window in regions.txt", kind, o.first,
                      o.last, o.cell_index));
      return;
    end
    if (o.first < base || o.last > limit)
      error($sformatf("%s burst %010h..%010h of cell %0d outside its window %010h..%010h", kind, o.first, o.last,
                      o.cell_index, base, limit));
  endfunction

  // A record closes the oldest open job of its cell with the same tag. Code 0x51 records
  // belong to descriptors that were never read.
  // The entries from CRING_CONS up to the records answered so far hold records software has not
  // consumed. CRING_CONS only moves forward, so taking its value at the W beat rather than at the
  // reservation can only let a record pass.
  function automatic void check_cring_entry(int cell_index, longint unsigned addr);
    int unsigned size = cring_size[cell_index];
    int unsigned entry = ((addr - cring_base[cell_index]) / 32) % size;
    int unsigned unread = (cring_acked[cell_index] + 2 * size - cring_cons[cell_index]) % (2 * size);
    if ((entry + size - cring_cons[cell_index] % size) % size < unread)
      error($sformatf("cell %0d: completion record written at %010h, entry %0d, with entries %0d to %0d unconsumed",
                      cell_index, addr, entry, cring_cons[cell_index] % size,
                      (cring_cons[cell_index] + unread - 1) % size));
  endfunction

  function automatic void close_job(int cell_index, logic [255:0] record);
    logic [7:0] status = record[7:0];
    logic [7:0] code = record[15:8];
    logic [31:0] tag = record[63:32];
    longint unsigned err_addr = {record[231:224], record[223:192]};
    if (status == 8'd5 && code == 8'h51) begin
      foreach (jobs[i])
        if (!jobs[i].closed && jobs[i].cell_index == cell_index && jobs[i].ring_addr == err_addr) begin
          error($sformatf("cell %0d: descriptor at %010h completed with code 51 after it was read", cell_index,
                          err_addr));
          jobs[i].closed = 1;
        end
      return;
    end
    foreach (jobs[i]) begin
      if (!jobs[i].closed && jobs[i].cell_index == cell_index && jobs[i].tag == tag) begin
        jobs[i].closed = 1;
        if (status != 0) check_done(i, record);
        if (jobs[i].reads_open != 0 || jobs[i].writes_open != 0)
          error($sformatf("cell %0d tag %08h: completion issued with %0d reads and %0d writes of the job open",
                          cell_index, tag, jobs[i].reads_open, jobs[i].writes_open));
        if ((status == 8'd1 || status == 8'd4) && jobs[i].reads_seen != 0)
          error($sformatf("cell %0d tag %08h: descriptor rejected with code %02h after %0d data reads",
                          cell_index, tag, code, jobs[i].reads_seen));
        return;
      end
    end
  endfunction

  function automatic void reset_tracking();
    jobs.delete();
    w_order.delete();
    w_order_beats = 0;
    pace_in_burst = 0;
    foreach (read_owner[i]) read_owner[i].kind = OWNER_NONE;
    foreach (write_owner[i]) write_owner[i].kind = OWNER_NONE;
    foreach (completion_cycles[c]) completion_cycles[c].delete();
  endfunction

  initial reset_tracking();

  always @(posedge clk) begin
    if (!rst_n) begin
      // The block drops its jobs; the memory drops its transactions unless held.
      if (!mem_hold) reset_tracking();
      else jobs.delete();
    end else begin
      pace_edge();
      if (m_axi_arvalid && m_axi_arready) begin
        automatic owner_t o = find_owner(0, m_axi_araddr, m_axi_arlen);
        check_owner_window(0, o);
        if (o.kind == OWNER_DESCRIPTOR && m_axi_arlen != 0)
          error($sformatf("descriptor read %010h of %0d beats", m_axi_araddr, m_axi_arlen + 1));
        if (o.job >= 0) begin
          jobs[o.job].reads_open++;
          jobs[o.job].reads_seen++;
        end
        read_owner[m_axi_arid] = o;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        automatic owner_t o = read_owner[m_axi_rid];
        if (o.kind == OWNER_DESCRIPTOR && !m_axi_rresp[1])
          jobs.push_back(decode_descriptor(o.cell_index, o.first, m_axi_rdata));
        if (m_axi_rlast && o.job >= 0 && o.job < jobs.size()) jobs[o.job].reads_open--;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        automatic owner_t o = find_owner(1, m_axi_awaddr, m_axi_awlen);
        check_owner_window(1, o);
        if (o.kind == OWNER_COMPLETION && m_axi_awlen != 0)
          error($sformatf("completion write %010h of %0d beats", m_axi_awaddr, m_axi_awlen + 1));
        if (o.job >= 0) jobs[o.job].writes_open++;
        race_note_write(o);
        write_owner[m_axi_awid] = o;
        w_order.push_back(o);
      end
      if (m_axi_wvalid && m_axi_wready && w_order.size() != 0) begin
        if (w_order[0].kind == OWNER_COMPLETION) begin
          if (m_axi_wstrb != 64'h00000000_FFFFFFFF && m_axi_wstrb != 64'hFFFFFFFF_00000000)
            error($sformatf("completion write %010h with strobes %016h, not one half of the beat", w_order[0].first,
                            m_axi_wstrb));
          if (&m_axi_wstrb[31:0]) begin
            check_cring_entry(w_order[0].cell_index, w_order[0].first);
            close_job(w_order[0].cell_index, m_axi_wdata[255:0]);
          end
          if (&m_axi_wstrb[63:32]) begin
            check_cring_entry(w_order[0].cell_index, w_order[0].first + 32);
            close_job(w_order[0].cell_index, m_axi_wdata[511:256]);
          end
        end
        if (m_axi_wlast) void'(w_order.pop_front());
      end
      if (m_axi_bvalid && m_axi_bready) begin
        automatic owner_t o = write_owner[m_axi_bid];
        if (o.job >= 0 && o.job < jobs.size()) jobs[o.job].writes_open--;
        if (m_axi_bresp[1]) race_note_write_error(o);
        if (o.kind == OWNER_COMPLETION && !m_axi_bresp[1]) begin
          completion_cycles[o.cell_index].push_back(cycle);
          cring_acked[o.cell_index] = (cring_acked[o.cell_index] + 1) % (2 * cring_size[o.cell_index]);
        end
      end
    end
  end
  // ---------------------------------------------------------------------------------------------

  // W pace of LLR and SINR bursts: beats against the cycles from the first to the last beat of
  // each burst, and against the cycles in which such a burst had its AW taken and beats left
  longint unsigned pace_beats = 0;
  longint unsigned pace_span = 0;
  longint unsigned pace_open = 0;
  longint unsigned pace_first = 0;
  int unsigned pace_in_burst = 0;

  // Called by the tracking block before it takes the handshakes of the edge
  function automatic void pace_edge();
    bit data_open = 0;
    foreach (w_order[i]) if (w_order[i].kind == OWNER_DATA) data_open = 1;
    if (data_open) pace_open++;
    if (m_axi_wvalid && m_axi_wready && w_order.size() != 0 && w_order[0].kind == OWNER_DATA) begin
      if (pace_in_burst == 0) pace_first = cycle;
      pace_in_burst++;
      if (m_axi_wlast) begin
        pace_beats += pace_in_burst;
        pace_span += cycle - pace_first + 1;
        pace_in_burst = 0;
      end
    end
  endfunction

  // Pace since the last start, in beats per 1000 cycles, must reach both minimums
  task automatic w_pace(bit start, int unsigned burst_min, int unsigned open_min);
    longint unsigned in_burst;
    longint unsigned in_open;
    if (start) begin
      pace_beats = 0;
      pace_span = 0;
      pace_open = 0;
      return;
    end
    if (pace_beats == 0) begin
      error($sformatf("host.txt line %0d: no LLR or SINR burst written since the pace was started", host_line));
      return;
    end
    in_burst = 1000 * pace_beats / pace_span;
    in_open = 1000 * pace_beats / pace_open;
    $display("NOTE %s: W pace %0d beats in %0d burst cycles (%0d per 1000) and %0d open cycles (%0d per 1000)",
             case_name, pace_beats, pace_span, in_burst, pace_open, in_open);
    if (in_burst < burst_min || in_open < open_min)
      error($sformatf("host.txt line %0d: W pace %0d and %0d beats per 1000 cycles, below %0d and %0d", host_line,
                      in_burst, in_open, burst_min, open_min));
  endtask


  // File helpers

  function automatic string clean_line(string line);
    int cut = line.len();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") begin
        cut = i;
        break;
      end
    end
    line = line.substr(0, cut - 1);
    while (line.len() != 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r" ||
                               line[line.len()-1] == " " || line[line.len()-1] == "\t"))
      line = line.substr(0, line.len() - 2);
    while (line.len() != 0 && (line[0] == " " || line[0] == "\t")) line = line.substr(1, line.len() - 1);
    return line;
  endfunction

  function automatic int open_case_file(string name, bit required);
    int fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0 && required) error($sformatf("cannot open %s/%s", case_dir, name));
    return fd;
  endfunction

  // Numbers in hex take an optional 0x prefix; counts are decimal unless they carry one.
  function automatic bit parse_number(string token, bit hex_default, output longint unsigned value);
    int count;
    if (token.len() > 2 && token[0] == "0" && (token[1] == "x" || token[1] == "X")) begin
      token = token.substr(2, token.len() - 1);
      hex_default = 1;
    end
    if (token.len() == 0) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte c = token[i];
      bit digit = (c >= "0" && c <= "9");
      bit letter = (c >= "a" && c <= "f") || (c >= "A" && c <= "F");
      if (!(digit || (hex_default && letter) || c == "_")) return 0;
    end
    if (hex_default) count = $sscanf(token, "%h", value);
    else count = $sscanf(token, "%d", value);
    return count == 1;
  endfunction

  function automatic int split(string line, output string tokens[$]);
    string current = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t") begin
        if (current.len() != 0) tokens.push_back(current);
        current = "";
      end else current = {current, string'(line[i])};
    end
    if (current.len() != 0) tokens.push_back(current);
    return tokens.size();
  endfunction

  // Read a whole line however long it is
  function automatic bit read_line(int fd, output string line);
    string part;
    line = "";
    forever begin
      if ($fgets(part, fd) == 0) return line.len() != 0;
      line = {line, part};
      if (part.len() != 0 && part[part.len()-1] == "\n") return 1;
    end
  endfunction

  // mem.hex
  function automatic void load_memory();
    int fd;
    string line;
    string tokens[$];
    int number = 0;
    int loaded = 0;
    logic [39:0] addr;
    logic [511:0] data;
    fd = open_case_file("mem.hex", 1);
    if (fd == 0) return;
    while (read_line(fd, line)) begin
      number++;
      line = clean_line(line);
      if (line.len() == 0) continue;
      if (split(line, tokens) != 2 || tokens[0].len() != 10 || tokens[1].len() != 128 ||
          $sscanf(tokens[0], "%h", addr) != 1 || $sscanf(tokens[1], "%h", data) != 1 || addr[5:0] != 0) begin
        error($sformatf("mem.hex line %0d not understood: %s", number, line));
        continue;
      end
      u_mem.load_beat(addr, data);
      initial_beats[addr>>6] = data;
      loaded++;
    end
    $fclose(fd);
    $display("NOTE %s: %0d memory beats loaded", case_name, loaded);
  endfunction

  // regions.txt
  function automatic void load_regions();
    int fd;
    string line;
    string tokens[$];
    int number = 0;
    longint unsigned base;
    longint unsigned limit;
    longint unsigned cell_index;
    fd = open_case_file("regions.txt", 1);
    if (fd == 0) return;
    while (read_line(fd, line)) begin
      number++;
      line = clean_line(line);
      if (line.len() == 0) continue;
      void'(split(line, tokens));
      if (tokens.size() == 2 && parse_number(tokens[0], 1, base) && parse_number(tokens[1], 1, limit)) begin
        u_mem.add_write_region(base, limit);
      end else if (tokens.size() == 4 && tokens[0] == "window" && parse_number(tokens[1], 0, cell_index) &&
                   parse_number(tokens[2], 1, base) && parse_number(tokens[3], 1, limit)) begin
        window_t w;
        w.cell_index  = int'(cell_index);
        w.base  = base;
        w.limit = limit;
        windows.push_back(w);
      end else error($sformatf("regions.txt line %0d not understood: %s", number, line));
    end
    $fclose(fd);

    // Without any region every write is outside, which is what an empty list means.
    u_mem.regions_armed = 1;
  endfunction

  // expect.hex holds exact bytes. partial.hex holds bytes of killed jobs, each of which
  // must either hold the expected value or still hold its initial value.
  function automatic void compare_memory(string name, bit partial);
    int fd;
    string line;
    string tokens[$];
    int number = 0;
    int beats_checked = 0;
    int bytes_wrong = 0;
    int beats_wrong = 0;
    logic [39:0] addr;
    logic [511:0] expected;
    logic [511:0] seen;
    logic [511:0] initial_value;
    logic [63:0] mask;
    fd = open_case_file(name, !partial);
    if (fd == 0) return;
    while (read_line(fd, line)) begin
      int wrong_here = 0;
      number++;
      line = clean_line(line);
      if (line.len() == 0) continue;
      if (split(line, tokens) != 3 || tokens[0].len() != 10 || tokens[1].len() != 128 || tokens[2].len() != 16 ||
          $sscanf(tokens[0], "%h", addr) != 1 || $sscanf(tokens[1], "%h", expected) != 1 ||
          $sscanf(tokens[2], "%h", mask) != 1 || addr[5:0] != 0) begin
        error($sformatf("%s line %0d not understood: %s", name, number, line));
        continue;
      end
      seen = u_mem.peek_beat(addr);
      initial_value = initial_beats.exists(addr >> 6) ? initial_beats[addr>>6] : '0;
      beats_checked++;
      for (int b = 0; b < 64; b++) begin
        if (mask[b] && seen[8*b+:8] !== expected[8*b+:8] && !(partial && seen[8*b+:8] === initial_value[8*b+:8])) begin
          bytes_wrong++;
          wrong_here++;
          if (bytes_wrong <= MAX_REPORT)
            $display("ERROR memory %010h: expected %02h%s seen %02h", addr + b, expected[8*b+:8],
                     partial ? $sformatf(" or initial %02h", initial_value[8*b+:8]) : "", seen[8*b+:8]);
        end
      end
      if (wrong_here != 0) beats_wrong++;
    end
    $fclose(fd);
    if (bytes_wrong != 0) begin
      errors += bytes_wrong;
      $display("ERROR %s: %0d bytes differ in %0d of %0d beats", name, bytes_wrong, beats_wrong, beats_checked);
    end else $display("NOTE %s: %0d beats of %s match", case_name, beats_checked, name);
  endfunction

  // Host actions

  function automatic logic [11:0] cell_reg(int cell_index, int offset);
    return 12'(32'h100 + cell_index * 32'h80 + offset);
  endfunction

  // Ring placement as last written, to let the memory accept rewrites in completion rings and
  // to tell ring accesses from data
  logic [39:0] cring_base[8];
  int unsigned cring_size[8];
  // Completion records answered OKAY and the last CRING_CONS written, both modulo 2*CRING_SIZE,
  // so that a record written over an entry software has not consumed fails the case
  int unsigned cring_acked[8];
  int unsigned cring_cons[8];
  logic [39:0] dring_base[8];
  int unsigned dring_size[8];
  bit ring_set[8];

  task automatic host_write(logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;
    u_host.write(addr, data, resp);
    if (resp !== 2'b00) error($sformatf("register write %03h = %08h answered %0d", addr, data, resp));
    if (addr >= 12'h100 && addr < 12'h500) begin
      int cell_index = (int'(addr) - 'h100) / 'h80;
      case ({addr[6:2], 2'b00})
        7'h20: begin
          dring_base[cell_index][31:0] = {data[31:6], 6'd0};
          ring_set[cell_index] = 1;
        end
        7'h24: dring_base[cell_index][39:32] = data[7:0];
        7'h28: dring_size[cell_index] = (data >= 2 && data <= 1024) ? data : dring_size[cell_index];
        7'h34: cring_base[cell_index][31:0] = data;
        7'h38: cring_base[cell_index][39:32] = data[7:0];
        7'h3C: begin
          if (data >= 2 && data <= 1024 && (data & (data - 1)) == 0) begin
            cring_size[cell_index] = data;
            cring_acked[cell_index] = 0;
            cring_cons[cell_index] = 0;
          end
        end
        7'h44: cring_cons[cell_index] = data & (2 * cring_size[cell_index] - 1);
        default: return;
      endcase
      u_mem.allow_rewrite(cring_base[cell_index], cring_base[cell_index] + 32 * cring_size[cell_index] - 1);
    end
  endtask

  task automatic host_read(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_host.read(addr, data, resp);
    if (resp !== 2'b00) error($sformatf("register read %03h answered %0d", addr, resp));
  endtask

  // Take completions until n are consumed, clearing the interrupt after each pass.
  // The producer is read again after the clear, so a completion that lands between
  // the read and the clear is not left waiting for an interrupt that already fired.
  task automatic service(int cell_index, int unsigned wanted);
    logic [31:0] size;
    logic [31:0] cons;
    logic [31:0] prod;
    int unsigned taken = 0;
    int unsigned modulus;
    host_read(cell_reg(cell_index, 'h3C), size);
    host_read(cell_reg(cell_index, 'h44), cons);
    modulus = 2 * size;
    if (size < 2 || size > 1024) begin
      error($sformatf("service %0d: CRING_SIZE reads %0d", cell_index, size));
      return;
    end
    while (taken < wanted) begin
      while (irq[cell_index] !== 1'b1) @(posedge clk);
      forever begin
        int unsigned fresh;
        host_read(cell_reg(cell_index, 'h40), prod);
        fresh = (prod + modulus - cons) % modulus;
        if (fresh == 0) break;
        taken += fresh;
        cons = prod;
        host_write(cell_reg(cell_index, 'h44), cons);
        host_write(cell_reg(cell_index, 'h48), 32'h7);
      end
    end
    if (taken != wanted) error($sformatf("service %0d: %0d completions taken, %0d expected", cell_index, taken, wanted));
  endtask


  // Extra host actions

  function automatic void forget_rings();
    foreach (cring_base[i]) begin
      cring_base[i] = '0;
      cring_size[i] = 2;
      cring_acked[i] = 0;
      cring_cons[i] = 0;
      dring_base[i] = '0;
      dring_size[i] = 2;
      ring_set[i] = 0;
    end
  endfunction

  task automatic poll(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, longint unsigned limit);
    logic [31:0] seen;
    longint unsigned start = cycle;
    forever begin
      host_read(addr, seen);
      if ((seen & mask) == (value & mask)) return;
      if (cycle - start > limit) begin
        error($sformatf("host.txt line %0d: %03h still reads %08h after %0d cycles, waiting for %08h mask %08h",
                        host_line, addr, seen, limit, value, mask));
        return;
      end
      repeat (16) @(posedge clk);
    end
  endtask

  // One write and one read of the same register in flight together. The read returns the old
  // value unless its data was sampled at a later edge than the write took effect.
  longint unsigned bvalid_rise;
  longint unsigned rvalid_rise;
  logic s_bvalid_seen;
  logic s_rvalid_seen;

  always @(posedge clk) begin
    s_bvalid_seen <= s_axil_bvalid;
    s_rvalid_seen <= s_axil_rvalid;
    if (s_axil_bvalid && !s_bvalid_seen) bvalid_rise <= cycle;
    if (s_axil_rvalid && !s_rvalid_seen) rvalid_rise <= cycle;
  end

  int unsigned write_read_same_edge = 0;
  int unsigned write_read_read_first = 0;
  int unsigned write_read_write_first = 0;

  // The read may name another register than the write, with the value it takes after the write.
  task automatic write_read(logic [11:0] addr, logic [31:0] data, logic [31:0] old, int unsigned read_delay,
                            logic [11:0] read_addr, logic [31:0] new_value);
    logic [1:0] wresp;
    logic [1:0] rresp;
    logic [31:0] seen;
    logic [31:0] expected;
    fork
      u_host.write(addr, data, wresp);
      begin
        repeat (read_delay) @(posedge clk);
        u_host.read(read_addr, seen, rresp);
      end
    join
    // the edge monitor updates after the last handshake
    @(posedge clk);
    if (wresp !== 2'b00 || rresp !== 2'b00)
      error($sformatf("host.txt line %0d: write and read of %03h answered %0d and %0d", host_line, addr, wresp,
                      rresp));
    expected = (rvalid_rise <= bvalid_rise) ? old : new_value;
    if (rvalid_rise == bvalid_rise) write_read_same_edge++;
    if (rvalid_rise < bvalid_rise) write_read_read_first++;
    if (rvalid_rise > bvalid_rise) write_read_write_first++;
    if (seen !== expected)
      error($sformatf("host.txt line %0d: read of %03h with rvalid at cycle %0d and bvalid at %0d gave %08h, not %08h",
                      host_line, read_addr, rvalid_rise, bvalid_rise, seen, expected));
    else
      $display("NOTE %s: write of %03h and read of %03h, rvalid at %0d, bvalid at %0d, read %08h", case_name, addr,
               read_addr, rvalid_rise, bvalid_rise, seen);
  endtask

  // The completion interrupt rises timer cycles after the oldest completion written since the
  // action began, measured from that record's write response, within the slack.
  task automatic irq_timer(int cell_index, longint unsigned timer, longint unsigned slack);
    longint unsigned start = cycle;
    int unsigned first = completion_cycles[cell_index].size();
    longint unsigned oldest;
    longint unsigned delay;
    while (irq[cell_index] !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > timer + 100_000) begin
        error($sformatf("host.txt line %0d: irq %0d not raised", host_line, cell_index));
        return;
      end
    end
    if (completion_cycles[cell_index].size() <= first) begin
      error($sformatf("host.txt line %0d: irq %0d raised with no completion written since the action began",
                      host_line, cell_index));
      return;
    end
    oldest = completion_cycles[cell_index][first];
    delay = cycle - oldest;
    if (delay < timer || delay > timer + slack)
      error($sformatf("host.txt line %0d: irq %0d raised %0d cycles after the oldest pending completion, not %0d to %0d",
                      host_line, cell_index, delay, timer, timer + slack));
    else
      $display("NOTE %s: irq %0d raised %0d cycles after the oldest pending completion", case_name, cell_index,
               delay);
  endtask

  // Reset of the block alone. The memory keeps its state, so it must hold no open transaction.
  task automatic reset_block(int cycles);
    if (!u_mem.idle()) error($sformatf("host.txt line %0d: block reset with memory transactions open", host_line));
    mem_hold = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    mem_hold = 1'b0;
    forget_rings();
  endtask

  // Performance host actions: sample, counters, same

  task automatic print_counters(string kind, bit all_counters);
    logic [31:0] value[5];
    for (int c = 0; c < 8; c++) begin
      longint unsigned when = cycle;
      for (int k = 0; k < (all_counters ? 5 : 2); k++) host_read(cell_reg(c, 'h60 + 4 * k), value[k]);
      if (all_counters)
        $display("PERF %s %0d %0d %0d %0d %0d %0d %0d", kind, when, c, value[0], value[1], value[2], value[3], value[4]);
      else $display("PERF %s %0d %0d %0d %0d", kind, when, c, value[0], value[1]);
    end
  endtask

  function automatic int unsigned differing_bytes(longint unsigned a, longint unsigned b, longint unsigned length);
    int unsigned wrong = 0;
    for (longint unsigned i = 0; i < length; i++) begin
      logic [511:0] beat_a = u_mem.peek_beat(40'((a + i) & ~64'h3F));
      logic [511:0] beat_b = u_mem.peek_beat(40'((b + i) & ~64'h3F));
      if (beat_a[8*((a+i)%64)+:8] !== beat_b[8*((b+i)%64)+:8]) wrong++;
    end
    return wrong;
  endfunction

  task automatic perf_action(string tokens[$], output bit understood);
    longint unsigned a, b, c;
    understood = 1;
    if (tokens[0] == "sample" && tokens.size() == 3 && parse_number(tokens[1], 0, a) && parse_number(tokens[2], 0, b)) begin
      longint unsigned start = cycle;
      for (longint unsigned i = 0; i < b; i++) begin
        while (cycle < start + i * a) @(posedge clk);
        print_counters("sample", 0);

        // Flush, so a run stopped by its time-out still leaves its samples
        $fflush;
      end
    end else if (tokens[0] == "counters" && tokens.size() == 1) print_counters("counters", 1);
    else if (tokens[0] == "same" && tokens.size() == 4 && parse_number(tokens[1], 1, a) && parse_number(tokens[2], 1, b) &&
             parse_number(tokens[3], 0, c))
      $display("PERF same %010h %010h %0d %0d", a, b, c, differing_bytes(a, b, c));
    else understood = 0;
  endtask

`include "dv/tb/tb_races.sv"

  task automatic run_host();
    int fd;
    string line;
    string tokens[$];
    longint unsigned a;
    longint unsigned b;
    longint unsigned c;
    logic [31:0] seen;
    fd = open_case_file("host.txt", 1);
    if (fd == 0) return;
    while (read_line(fd, line)) begin
      host_line++;
      line = clean_line(line);
      if (line.len() == 0) continue;
      host_text = line;
      void'(split(line, tokens));
      case (tokens[0])
        "write": begin
          if (tokens.size() == 3 && parse_number(tokens[1], 1, a) && parse_number(tokens[2], 1, b))
            host_write(12'(a), 32'(b));
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "read": begin
          if (tokens.size() == 4 && parse_number(tokens[1], 1, a) && parse_number(tokens[2], 1, b) &&
              parse_number(tokens[3], 1, c)) begin
            host_read(12'(a), seen);
            if ((seen & 32'(c)) !== (32'(b) & 32'(c)))
              error($sformatf("host.txt line %0d: read %03h expected %08h mask %08h seen %08h", host_line, a, b,
                              c, seen));
          end else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "wait": begin
          if (tokens.size() == 2 && parse_number(tokens[1], 0, a)) repeat (a) @(posedge clk);
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "doorbell": begin
          if (tokens.size() == 3 && parse_number(tokens[1], 0, a) && parse_number(tokens[2], 0, b) && a < 8)
            host_write(cell_reg(int'(a), 'h2C), 32'(b));
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "service": begin
          if (tokens.size() == 3 && parse_number(tokens[1], 0, a) && parse_number(tokens[2], 0, b) && a < 8)
            service(int'(a), int'(b));
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "rderr", "wrerr": begin
          if (tokens.size() == 3 && parse_number(tokens[1], 1, a) && parse_number(tokens[2], 0, b) &&
              (b == 0 || b == 2 || b == 3)) begin
            if (tokens[0] == "rderr") u_mem.arm_read_error(a, 2'(b));
            else u_mem.arm_write_error(a, 2'(b));
          end else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "reset": begin
          if (tokens.size() == 2 && parse_number(tokens[1], 0, a) && a >= 1) begin
            rst_n <= 1'b0;
            repeat (a) @(posedge clk);
            rst_n <= 1'b1;
            forget_rings();
          end else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "timeout": begin
          if (tokens.size() == 2 && parse_number(tokens[1], 0, a)) watchdog_limit = a;
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "rderr_burst": begin
          longint unsigned nth;
          longint unsigned beat;
          longint unsigned kind;
          if (tokens.size() == 6 && parse_number(tokens[1], 1, a) && parse_number(tokens[2], 1, b) &&
              parse_number(tokens[3], 0, nth) && parse_number(tokens[4], 0, beat) &&
              parse_number(tokens[5], 0, kind) && nth >= 1 && beat < 16 && (kind == 2 || kind == 3))
            u_mem.arm_read_error_burst(a, b, int'(nth), int'(beat), 2'(kind));
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "memlat": begin
          longint unsigned ready;
          longint unsigned valid;
          if (tokens.size() == 3 && parse_number(tokens[1], 0, a) && parse_number(tokens[2], 0, b))
            u_mem.set_latency(int'(a), int'(b));
          else if (tokens.size() == 5 && parse_number(tokens[1], 0, a) && parse_number(tokens[2], 0, b) &&
                   parse_number(tokens[3], 0, ready) && parse_number(tokens[4], 0, valid) && ready >= 1 &&
                   ready <= 100 && valid >= 1 && valid <= 100) begin
            u_mem.set_latency(int'(a), int'(b));
            u_mem.set_handshake(int'(ready), int'(valid));
          end else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "exokay": begin
          if (tokens.size() == 2 && parse_number(tokens[1], 0, a) && a <= 100) u_mem.exokay_percent = int'(a);
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "stalls": begin
          if (tokens.size() == 2 && parse_number(tokens[1], 0, a)) u_mem.stall_gap = int'(a);
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "stall": begin
          if (!(tokens.size() == 3 && parse_number(tokens[2], 0, a) && u_mem.stall(tokens[1], int'(a))))
            error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "pattern": begin
          if (!(tokens.size() == 4 && parse_number(tokens[2], 0, a) && parse_number(tokens[3], 0, b) && a >= 1 &&
                u_mem.set_pattern(tokens[1], int'(a), int'(b))))
            error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "first_wait": begin
          if (!(tokens.size() == 3 && parse_number(tokens[2], 0, a) && u_mem.set_first_wait(tokens[1], int'(a))))
            error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "w_pace": begin
          if (tokens.size() == 2 && tokens[1] == "start") w_pace(1, 0, 0);
          else if (tokens.size() == 3 && parse_number(tokens[1], 0, a) && parse_number(tokens[2], 0, b))
            w_pace(0, int'(a), int'(b));
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "poll": begin
          longint unsigned limit;
          if (tokens.size() == 5 && parse_number(tokens[1], 1, a) && parse_number(tokens[2], 1, b) &&
              parse_number(tokens[3], 1, c) && parse_number(tokens[4], 0, limit))
            poll(12'(a), 32'(b), 32'(c), limit);
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "write_read": begin
          longint unsigned delay = 0;
          if ((tokens.size() == 4 || (tokens.size() == 5 && parse_number(tokens[4], 0, delay))) &&
              parse_number(tokens[1], 1, a) && parse_number(tokens[2], 1, b) && parse_number(tokens[3], 1, c))
            write_read(12'(a), 32'(b), 32'(c), int'(delay), 12'(a), 32'(b));
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "irq_timer": begin
          longint unsigned slack;
          if (tokens.size() == 4 && parse_number(tokens[1], 0, a) && parse_number(tokens[2], 0, b) &&
              parse_number(tokens[3], 0, slack) && a < 8)
            irq_timer(int'(a), b, slack);
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "reset_block": begin
          if (tokens.size() == 2 && parse_number(tokens[1], 0, a) && a >= 1) reset_block(int'(a));
          else error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        "sample", "counters", "same": begin
          bit understood;
          perf_action(tokens, understood);
          if (!understood) error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
        default: begin
          bit understood;
          race_action(tokens, understood);
          if (!understood) error($sformatf("host.txt line %0d not understood: %s", host_line, line));
        end
      endcase
    end
    $fclose(fd);
  endtask

  // The memory must fall quiet before the compare, because a write still in flight
  // could land after the bytes were checked.
  task automatic drain();
    int unsigned quiet = 0;
    int unsigned waited = 0;
    while (quiet < 64) begin
      @(posedge clk);
      quiet = u_mem.idle() ? quiet + 1 : 0;
      if (++waited > 100_000) begin
        error("memory traffic still running 100000 cycles after the last host action");
        return;
      end
    end
  endtask

  initial begin : runner
    int unsigned seed = 1;
    int unsigned nth;
    int unsigned nth_kind = 2;
    longint unsigned limit;
    if (!$value$plusargs("CASE=%s", case_dir)) begin
      case_name = "(none)";
      error("no +CASE=<dir> given");
      finish_case("");
    end
    case_name = case_dir;
    if (!$value$plusargs("SEED=%d", seed)) void'($value$plusargs("verilator+seed+%d", seed));
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    if ($value$plusargs("MEM_RDERR_NTH=%d", nth)) begin
      void'($value$plusargs("MEM_RDERR_KIND=%d", nth_kind));
      u_mem.arm_read_error_nth(nth, 2'(nth_kind));
    end
    $display("NOTE %s: seed %0d", case_name, seed);

    foreach (cring_base[i]) begin
      cring_base[i] = '0;
      cring_size[i] = 2;
      dring_base[i] = '0;
      dring_size[i] = 2;
      ring_set[i] = 0;
    end
    load_memory();
    load_regions();

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    run_host();
    drain();
    compare_memory("expect.hex", 0);
    compare_memory("partial.hex", 1);
    reach_summary();
    park_summary();
    foreach (u_mem.burst_errors[e])
      if (u_mem.burst_errors[e].seen < u_mem.burst_errors[e].nth)
        error($sformatf("armed read error on burst %0d of %010h..%010h never fired (%0d bursts seen)",
                        u_mem.burst_errors[e].nth, u_mem.burst_errors[e].base, u_mem.burst_errors[e].limit,
                        u_mem.burst_errors[e].seen));
    finish_case("");
  end

endmodule

bind dl_top axi_checker u_axi_checker (.*);

`include "dv/tb/perf_monitor.sv"
