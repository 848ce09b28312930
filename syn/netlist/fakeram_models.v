// Behavioural models of the ASAP7 fakeram and fakeregfile macros for netlist simulation
//
// The pins follow the macros' LEF and Liberty views. Whatever the views leave
// open reads as X, so a netlist that relies on it shows up in simulation: the
// output between reads, a read of the word written in the same cycle, and any
// access with an unknown enable or address.

module dl_sim_regfile #(
    parameter DEPTH = 32,
    parameter WIDTH = 46
) (
    input wire wclk,
    input wire wen_in,
    input wire [$clog2(DEPTH)-1:0] waddr_in,
    input wire [WIDTH-1:0] wdata_in,
    input wire [WIDTH-1:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [$clog2(DEPTH)-1:0] raddr_in,
    output reg [WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Collision
  // The write and read clocks are the same net in every use, so a read of the
  // word being written is seen at the common edge.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule

module dl_sim_ram #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [$clog2(DEPTH)-1:0] addr_in,
    input wire [WIDTH-1:0] wd_in,
    output reg [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // The output is only defined after a read, never after a write or an idle cycle
  always @(posedge clk) begin
    rd_out <= {WIDTH{1'bx}};
    if (ce_in === 1'bx || (ce_in && (we_in === 1'bx || ^addr_in === 1'bx))) begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        mem[word] <= {WIDTH{1'bx}};
      end
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeregfile_32x46 (
    input wire wclk,
    input wire wen_in,
    input wire [4:0] waddr_in,
    input wire [45:0] wdata_in,
    input wire [45:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [4:0] raddr_in,
    output wire [45:0] rdata_out
);

  dl_sim_regfile #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_64x64 (
    input wire wclk,
    input wire wen_in,
    input wire [5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [5:0] raddr_in,
    output wire [63:0] rdata_out
);

  dl_sim_regfile #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_128x64 (
    input wire wclk,
    input wire wen_in,
    input wire [6:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,
    input wire rclk,
    input wire ren_in,
    input wire [6:0] raddr_in,
    output wire [63:0] rdata_out
);

  dl_sim_regfile #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeram7_64x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [5:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  dl_sim_ram #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x32 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  dl_sim_ram #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_256x64 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [63:0] wd_in,
    output wire [63:0] rd_out
);

  dl_sim_ram #(
      .DEPTH(256),
      .WIDTH(64)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram_256x128 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [127:0] wd_in,
    output wire [127:0] rd_out
);

  dl_sim_ram #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  dl_sim_ram #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_2048x39 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [10:0] addr_in,
    input wire [38:0] wd_in,
    output wire [38:0] rd_out
);

  dl_sim_ram #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
