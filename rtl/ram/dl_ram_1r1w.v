// Two-port RAM, one read and one write port, one-cycle read latency
//
// Behavioural model for simulation. The synthesis flow maps every array
// above 4,096 bits to the PDK's fakeram/fakeregfile macros, which have no
// write mask, so the wrapper takes whole-word writes only. A read of the
// address being written in the same cycle returns the old word. DEPTH must
// be at least 2.
module dl_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input wire clk,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] wr_addr,
    input wire [WIDTH-1:0] wr_data,
    input wire rd_en,
    input wire [$clog2(DEPTH)-1:0] rd_addr,
    output reg [WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end

endmodule
