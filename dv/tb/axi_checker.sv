// AXI4 and AXI4-Lite protocol checker for the dl_top ports

module axi_checker #(
    parameter int ID_W = 5,
    parameter int ADDR_W = 40,
    parameter int MAX_READS = 16,
    parameter int MAX_WRITES = 8
) (
    input logic              clk,
    input logic              rst_n,
    // AXI4 manager
    input logic [  ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [       7:0] m_axi_awlen,
    input logic [       2:0] m_axi_awsize,
    input logic [       1:0] m_axi_awburst,
    input logic              m_axi_awlock,
    input logic [       3:0] m_axi_awcache,
    input logic [       2:0] m_axi_awprot,
    input logic [       3:0] m_axi_awqos,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [     511:0] m_axi_wdata,
    input logic [      63:0] m_axi_wstrb,
    input logic              m_axi_wlast,
    input logic              m_axi_wvalid,
    input logic              m_axi_wready,
    input logic [  ID_W-1:0] m_axi_bid,
    input logic [       1:0] m_axi_bresp,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,
    input logic [  ID_W-1:0] m_axi_arid,
    input logic [ADDR_W-1:0] m_axi_araddr,
    input logic [       7:0] m_axi_arlen,
    input logic [       2:0] m_axi_arsize,
    input logic [       1:0] m_axi_arburst,
    input logic              m_axi_arlock,
    input logic [       3:0] m_axi_arcache,
    input logic [       2:0] m_axi_arprot,
    input logic [       3:0] m_axi_arqos,
    input logic              m_axi_arvalid,
    input logic              m_axi_arready,
    input logic [  ID_W-1:0] m_axi_rid,
    input logic [     511:0] m_axi_rdata,
    input logic [       1:0] m_axi_rresp,
    input logic              m_axi_rlast,
    input logic              m_axi_rvalid,
    input logic              m_axi_rready,
    // AXI4-Lite subordinate
    input logic [      11:0] s_axil_awaddr,
    input logic [       2:0] s_axil_awprot,
    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic [      31:0] s_axil_wdata,
    input logic [       3:0] s_axil_wstrb,
    input logic              s_axil_wvalid,
    input logic              s_axil_wready,
    input logic [       1:0] s_axil_bresp,
    input logic              s_axil_bvalid,
    input logic              s_axil_bready,
    input logic [      11:0] s_axil_araddr,
    input logic [       2:0] s_axil_arprot,
    input logic              s_axil_arvalid,
    input logic              s_axil_arready,
    input logic [      31:0] s_axil_rdata,
    input logic [       1:0] s_axil_rresp,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready,
    input logic [       7:0] irq
);

  // The tally lives in a package because the checker's instance path differs between the two tops.
  function automatic void fail(string what);
    tb_pkg::checker_errors++;
    if (tb_pkg::checker_errors <= 20) $display("ERROR axi_checker: %s at time %0t", what, $time);
  endfunction

  // Payload groups
  wire [ID_W+ADDR_W+8+3+2+1+4+3+4-1:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
    m_axi_awlock, m_axi_awcache, m_axi_awprot, m_axi_awqos
  };
  wire [ID_W+ADDR_W+8+3+2+1+4+3+4-1:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
    m_axi_arlock, m_axi_arcache, m_axi_arprot, m_axi_arqos
  };
  wire [512+64:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  wire [ID_W+1:0] b_payload = {m_axi_bid, m_axi_bresp};
  wire [ID_W+512+2:0] r_payload = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};
  wire [14:0] lite_aw_payload = {s_axil_awaddr, s_axil_awprot};
  wire [35:0] lite_w_payload = {s_axil_wdata, s_axil_wstrb};
  wire [14:0] lite_ar_payload = {s_axil_araddr, s_axil_arprot};
  wire [33:0] lite_r_payload = {s_axil_rdata, s_axil_rresp};

  // Valid held and payload stable until ready
  m_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(aw_payload))
  else fail("AW valid dropped or payload changed before ready");
  m_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(w_payload))
  else fail("W valid dropped or payload changed before ready");
  m_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(ar_payload))
  else fail("AR valid dropped or payload changed before ready");
  m_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(b_payload))
  else fail("B valid dropped or payload changed before ready (memory model)");
  m_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(r_payload))
  else fail("R valid dropped or payload changed before ready (memory model)");
  s_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(lite_aw_payload))
  else fail("AXI4-Lite AW valid dropped or payload changed before ready (host)");
  s_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(lite_w_payload))
  else fail("AXI4-Lite W valid dropped or payload changed before ready (host)");
  s_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(lite_ar_payload))
  else fail("AXI4-Lite AR valid dropped or payload changed before ready (host)");
  s_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else fail("AXI4-Lite B valid dropped or response changed before ready");
  s_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(lite_r_payload))
  else fail("AXI4-Lite R valid dropped or data changed before ready");

  // No valid during reset. The reset is synchronous, so outputs are checked from the second edge
  // with rst_n low, and never at the first edge of the run when registers hold random values.
  logic [1:0] edges_seen = 2'd0;
  always @(posedge clk) if (edges_seen != 2'd3) edges_seen <= edges_seen + 2'd1;
  wire settled = edges_seen >= 2'd2;

  m_reset_quiet :
  assert property (@(posedge clk) settled && !rst_n && !$past(rst_n) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid)
  else fail("AXI manager valid asserted during reset");
  s_reset_quiet :
  assert property (@(posedge clk) settled && !rst_n && !$past(rst_n) |->
      !s_axil_bvalid && !s_axil_rvalid && !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else fail("AXI4-Lite ready or response valid asserted during reset");
  irq_reset_quiet :
  assert property (@(posedge clk) settled && !rst_n && !$past(rst_n) |-> irq == 8'd0)
  else fail("irq asserted during reset");
  tb_reset_quiet :
  assert property (@(posedge clk) settled && !rst_n && !$past(rst_n) |->
      !m_axi_bvalid && !m_axi_rvalid &&
      (tb_pkg::host_requests_in_reset || (!s_axil_awvalid && !s_axil_wvalid && !s_axil_arvalid)))
  else fail("testbench valid asserted during reset");

  // Burst shape
  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && m_axi_awlen <= 8'd15 &&
      m_axi_awaddr[5:0] == 6'd0 && m_axi_awid < MAX_WRITES && !m_axi_awlock &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'd0 && m_axi_awqos == 4'd0)
  else fail($sformatf("AW shape: addr %010h len %0d size %0d burst %0d id %0d lock %0d cache %0h prot %0d qos %0d",
                      m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid,
                      m_axi_awlock, m_axi_awcache, m_axi_awprot, m_axi_awqos));
  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arlen <= 8'd15 &&
      m_axi_araddr[5:0] == 6'd0 && m_axi_arid < MAX_READS && !m_axi_arlock &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0)
  else fail($sformatf("AR shape: addr %010h len %0d size %0d burst %0d id %0d lock %0d cache %0h prot %0d qos %0d",
                      m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid,
                      m_axi_arlock, m_axi_arcache, m_axi_arprot, m_axi_arqos));
  aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen[3:0], 6'd0} + 13'd64) <= 13'd4096)
  else fail($sformatf("AW crosses 4 KiB: addr %010h len %0d", m_axi_awaddr, m_axi_awlen));
  ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[3:0], 6'd0} + 13'd64) <= 13'd4096)
  else fail($sformatf("AR crosses 4 KiB: addr %010h len %0d", m_axi_araddr, m_axi_arlen));

  // Outstanding transactions and IDs
  logic [(1<<ID_W)-1:0] reads_open;
  logic [(1<<ID_W)-1:0] writes_open;
  int unsigned read_count;
  int unsigned write_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
      read_count  <= 0;
      write_count <= 0;
    end else begin
      logic [(1<<ID_W)-1:0] r_next;
      logic [(1<<ID_W)-1:0] w_next;
      r_next = reads_open;
      w_next = writes_open;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) r_next[m_axi_rid] = 1'b0;
      if (m_axi_arvalid && m_axi_arready) r_next[m_axi_arid] = 1'b1;
      if (m_axi_bvalid && m_axi_bready) w_next[m_axi_bid] = 1'b0;
      if (m_axi_awvalid && m_axi_awready) w_next[m_axi_awid] = 1'b1;
      reads_open  <= r_next;
      writes_open <= w_next;
      read_count  <= $countones(r_next);
      write_count <= $countones(w_next);
    end
  end

  ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> !reads_open[m_axi_arid])
  else fail($sformatf("AR with ID %0d already outstanding", m_axi_arid));
  aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && m_axi_awready |-> !writes_open[m_axi_awid])
  else fail($sformatf("AW with ID %0d already outstanding", m_axi_awid));
  r_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> reads_open[m_axi_rid])
  else fail($sformatf("R with ID %0d not outstanding", m_axi_rid));
  b_id_open :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> writes_open[m_axi_bid])
  else fail($sformatf("B with ID %0d not outstanding", m_axi_bid));
  read_limit :
  assert property (@(posedge clk) disable iff (!rst_n) read_count <= MAX_READS)
  else fail($sformatf("%0d reads outstanding", read_count));
  write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) write_count <= MAX_WRITES)
  else fail($sformatf("%0d writes outstanding", write_count));

  // WLAST position. W may run ahead of its AW, so bursts are paired in order on both sides.
  typedef struct {
    int unsigned beats;
    bit checked;
  } w_burst_t;

  int unsigned aw_lengths[$];
  w_burst_t w_bursts[$];
  int unsigned w_beats;
  int unsigned aw_ahead;
  logic wlast_wrong;
  logic wstrb_wrong;

  always @(posedge clk) begin
    wlast_wrong <= 1'b0;
    wstrb_wrong <= 1'b0;
    if (!rst_n) begin
      aw_lengths.delete();
      w_bursts.delete();
      w_beats  = 0;
      aw_ahead <= 0;
    end else begin
      aw_ahead <= aw_ahead + (m_axi_awvalid && m_axi_awready) - (m_axi_wvalid && m_axi_wready && m_axi_wlast);
      if (m_axi_wvalid && m_axi_wready && w_beats != 0 && !m_axi_wlast && m_axi_wstrb != '1)
        wstrb_wrong <= 1'b1;
      if (m_axi_awvalid && m_axi_awready) aw_lengths.push_back(m_axi_awlen + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        bit known;
        w_burst_t done;
        w_beats++;
        known = aw_lengths.size() > w_bursts.size();
        if (known && (m_axi_wlast != (w_beats == aw_lengths[w_bursts.size()]))) wlast_wrong <= 1'b1;
        if (!known && w_beats > 16) wlast_wrong <= 1'b1;
        if (m_axi_wlast || (known && w_beats == aw_lengths[w_bursts.size()])) begin
          done.beats = w_beats;
          done.checked = known;
          w_bursts.push_back(done);
          w_beats = 0;
        end
      end
      while (aw_lengths.size() != 0 && w_bursts.size() != 0) begin
        if (!w_bursts[0].checked && w_bursts[0].beats != aw_lengths[0]) wlast_wrong <= 1'b1;
        void'(aw_lengths.pop_front());
        void'(w_bursts.pop_front());
      end
    end
  end

  w_last :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_wrong)
  else fail("WLAST not on the last beat of its burst");
  w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) !wstrb_wrong)
  else fail("partial write strobes on a middle beat of a burst");
  w_strobe_set :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0)
  else fail("write beat with every strobe clear");
  w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_ahead > 0)
  else fail("W beat presented before the AW handshake of its burst");

endmodule
