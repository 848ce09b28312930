// Single-port RAM, one-cycle read latency
//
// Behavioural model for simulation. The synthesis flow maps every array
// above 4,096 bits to the PDK's fakeram macros, which have no write mask,
// so the wrapper takes whole-word writes only. DEPTH must be at least 2.
// A write cycle leaves rd_data unchanged.
module dl_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input wire clk,
    input wire en,
    input wire wr_en,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wr_data,
    output reg [WIDTH-1:0] rd_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (wr_en) begin
        mem[addr] <= wr_data;
      end else begin
        rd_data <= mem[addr];
      end
    end
  end

endmodule
