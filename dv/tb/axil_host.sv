// AXI4-Lite host driving the register port

module axil_host (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);

  int unsigned ready_percent = 80;
  int unsigned stall_limit = 20000;
  int unsigned error_count = 0;

  // Race cases set these: no channel skew, ready always high, and the strobes of the next writes
  bit fixed_timing = 0;
  logic [3:0] strobe = 4'hF;

  initial begin
    void'($value$plusargs("HOST_READY_PCT=%d", ready_percent));
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  function automatic void stalled(string what, logic [11:0] addr);
    error_count++;
    $display("ERROR axil_host: %s at %03h got no handshake in %0d cycles", what, addr, stall_limit);
  endfunction

  function automatic void drop_bus();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
  endfunction

  // AW and W start together or one a few cycles ahead of the other, at random.
  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic [1:0] resp);
    int unsigned aw_delay;
    int unsigned w_delay;
    int unsigned cycles;
    bit aw_done;
    bit w_done;
    aw_delay = (fixed_timing || chance(50)) ? 0 : $urandom_range(3, 0);
    w_delay  = (fixed_timing || chance(50)) ? 0 : $urandom_range(3, 0);
    aw_done  = 0;
    w_done   = 0;
    cycles   = 0;
    resp     = 2'b11;
    while (!(aw_done && w_done)) begin
      if (!aw_done && !awvalid && cycles >= aw_delay) begin
        awaddr  <= addr;
        awprot  <= 3'b000;
        awvalid <= 1'b1;
      end
      if (!w_done && !wvalid && cycles >= w_delay) begin
        wdata  <= data;
        wstrb  <= strobe;
        wvalid <= 1'b1;
      end
      @(posedge clk);
      if (!rst_n) begin
        drop_bus();
        return;
      end
      cycles++;
      if (awvalid && awready) begin
        aw_done = 1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1;
        wvalid <= 1'b0;
      end
      if (cycles > stall_limit) begin
        stalled("write address or data", addr);
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        return;
      end
    end
    cycles = 0;
    forever begin
      bready <= fixed_timing || chance(ready_percent);
      @(posedge clk);
      if (!rst_n) begin
        drop_bus();
        return;
      end
      if (bvalid && bready) begin
        resp = bresp;
        bready <= 1'b0;
        break;
      end
      if (++cycles > stall_limit) begin
        stalled("write response", addr);
        bready <= 1'b0;
        return;
      end
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned cycles;
    data = '0;
    resp = 2'b11;
    cycles = 0;
    araddr  <= addr;
    arprot  <= 3'b000;
    arvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        drop_bus();
        return;
      end
      if (arready) begin
        arvalid <= 1'b0;
        break;
      end
      if (++cycles > stall_limit) begin
        stalled("read address", addr);
        arvalid <= 1'b0;
        return;
      end
    end
    cycles = 0;
    forever begin
      rready <= fixed_timing || chance(ready_percent);
      @(posedge clk);
      if (!rst_n) begin
        drop_bus();
        return;
      end
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        rready <= 1'b0;
        break;
      end
      if (++cycles > stall_limit) begin
        stalled("read data", addr);
        rready <= 1'b0;
        return;
      end
    end
  endtask

  // Single channels, for actions that take the port apart. Each presents its request from the
  // next edge and waits for the handshake, and none of them gives up on reset, so a request can
  // be held through one. The handshake edge goes to the caller as the cycle count it passes in.
  task automatic send_aw(input logic [11:0] addr, ref longint unsigned clock, output longint unsigned taken);
    int unsigned cycles = 0;
    awaddr  <= addr;
    awprot  <= 3'b000;
    awvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (awvalid && awready && rst_n) break;
      if (++cycles > stall_limit) begin
        stalled("write address", addr);
        break;
      end
    end
    taken = clock;
    awvalid <= 1'b0;
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, ref longint unsigned clock,
                        output longint unsigned taken);
    int unsigned cycles = 0;
    wdata  <= data;
    wstrb  <= strb;
    wvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (wvalid && wready && rst_n) break;
      if (++cycles > stall_limit) begin
        stalled("write data", 12'h000);
        break;
      end
    end
    taken = clock;
    wvalid <= 1'b0;
  endtask

  // Presents one half of a write for up to cycles edges and leaves it up if it was not taken,
  // for a reset to cut
  task automatic offer_half(input bit address_half, input logic [11:0] addr, input logic [31:0] data,
                            input int unsigned cycles, output bit taken);
    taken = 0;
    if (address_half) begin
      awaddr  <= addr;
      awprot  <= 3'b000;
      awvalid <= 1'b1;
    end else begin
      wdata  <= data;
      wstrb  <= 4'hF;
      wvalid <= 1'b1;
    end
    repeat (cycles) begin
      @(posedge clk);
      if ((awvalid && awready) || (wvalid && wready)) begin
        taken = 1;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        return;
      end
    end
  endtask

  task automatic drop_requests();
    drop_bus();
  endtask

  // Waits for BVALID, keeps BREADY low for hold cycles after it was first seen, then takes it
  task automatic take_b(input int unsigned hold, ref longint unsigned clock, output logic [1:0] resp,
                        output longint unsigned taken);
    int unsigned cycles = 0;
    resp = 2'b11;
    bready <= 1'b0;
    do begin
      @(posedge clk);
      if (++cycles > stall_limit) begin
        stalled("write response", 12'h000);
        taken = clock;
        return;
      end
    end while (!(bvalid && rst_n));
    repeat (hold) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!(bvalid && bready && rst_n));
    resp = bresp;
    taken = clock;
    bready <= 1'b0;
  endtask

  task automatic send_ar(input logic [11:0] addr, ref longint unsigned clock, output longint unsigned taken);
    int unsigned cycles = 0;
    araddr  <= addr;
    arprot  <= 3'b000;
    arvalid <= 1'b1;
    forever begin
      @(posedge clk);
      if (arvalid && arready && rst_n) break;
      if (++cycles > stall_limit) begin
        stalled("read address", addr);
        break;
      end
    end
    taken = clock;
    arvalid <= 1'b0;
  endtask

  task automatic take_r(input int unsigned hold, ref longint unsigned clock, output logic [31:0] data,
                        output logic [1:0] resp, output longint unsigned taken);
    int unsigned cycles = 0;
    data = '0;
    resp = 2'b11;
    rready <= 1'b0;
    do begin
      @(posedge clk);
      if (++cycles > stall_limit) begin
        stalled("read data", 12'h000);
        taken = clock;
        return;
      end
    end while (!(rvalid && rst_n));
    repeat (hold) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!(rvalid && rready && rst_n));
    data = rdata;
    resp = rresp;
    taken = clock;
    rready <= 1'b0;
  endtask

endmodule
