// Bound assertions of dl_regs: AXI4-Lite subordinate rules, reset behaviour and counter reads
`include "dl_defs.vh"

module dl_regs_checker (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,
    input logic [`DL_NCELLS-1:0] irq,
    input logic [`DL_NCELLS-1:0] cell_enable,
    input logic [`DL_NCELLS-1:0] cell_halted,
    input logic [`DL_NCELLS-1:0] cell_abort_start,
    input logic [`DL_NCELLS-1:0] cell_doorbell,
    input logic [`DL_NCELLS-1:0] cell_dring_clear,
    input logic [`DL_NCELLS-1:0] cell_cring_clear,
    input logic write_apply,
    input logic ar_full_reg,
    input logic [`DL_AXIL_ADDR_W-1:2] ar_addr_reg,
    input logic [`DL_NCELLS*32-1:0] cell_cnt_cycles,
    input logic [`DL_NCELLS*32-1:0] cell_cnt_iters,
    input logic [`DL_NCELLS*32-1:0] cell_cnt_degraded,
    input logic [`DL_NCELLS*32-1:0] cell_cnt_jobs
);

  // Nothing is accepted or answered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_reset_no_response :
  assert property (@(posedge clk) !rst_n |=> !s_axil_bvalid && !s_axil_rvalid && irq == '0);

  // Responses hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  a_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bresp == 2'b00 && s_axil_rresp == 2'b00);

  // One register write per cycle, so at most one doorbell or abort start
  a_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cell_doorbell | cell_abort_start));

  // An aborting cell is never enabled, nor a halted one
  a_abort_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) |cell_abort_start |=> (cell_enable & $past(
      cell_abort_start
  )) == '0);

  // A ring size write clears the indices of one disabled cell in the cycle
  // the write is applied, so that they change at the same edge as the size
  a_clear_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cell_dring_clear | cell_cring_clear) != '0 |-> write_apply && $onehot(
      cell_dring_clear | cell_cring_clear
  ) && ((cell_dring_clear | cell_cring_clear) & cell_enable) == '0);

  a_halt_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) (cell_enable & cell_halted) == '0);

  // Counter registers read the unit counters at the offsets of the interface specification
  for (genvar c = 0; c < `DL_NCELLS; c++) begin : g_count
    localparam logic [11:0] Base = 12'h100 + 12'h080 * c;

    a_read_cnt_cycles :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_full_reg && {ar_addr_reg, 2'b00} == Base + 12'h060 |=> s_axil_rdata == $past(
        cell_cnt_cycles[c*32+:32]
    ));

    a_read_cnt_iters :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_full_reg && {ar_addr_reg, 2'b00} == Base + 12'h064 |=> s_axil_rdata == $past(
        cell_cnt_iters[c*32+:32]
    ));

    a_read_cnt_degraded :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_full_reg && {ar_addr_reg, 2'b00} == Base + 12'h068 |=> s_axil_rdata == $past(
        cell_cnt_degraded[c*32+:32]
    ));

    a_read_cnt_jobs :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_full_reg && {ar_addr_reg, 2'b00} == Base + 12'h070 |=> s_axil_rdata == $past(
        cell_cnt_jobs[c*32+:32]
    ));
  end

endmodule

bind dl_regs dl_regs_checker u_dl_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .irq(irq),
    .cell_enable(cell_enable),
    .cell_halted(cell_halted),
    .cell_abort_start(cell_abort_start),
    .cell_doorbell(cell_doorbell),
    .cell_dring_clear(cell_dring_clear),
    .cell_cring_clear(cell_cring_clear),
    .write_apply(write_apply),
    .ar_full_reg(ar_full_reg),
    .ar_addr_reg(ar_addr_reg),
    .cell_cnt_cycles(cell_cnt_cycles),
    .cell_cnt_iters(cell_cnt_iters),
    .cell_cnt_degraded(cell_cnt_degraded),
    .cell_cnt_jobs(cell_cnt_jobs)
);
